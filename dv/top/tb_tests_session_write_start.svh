// Session entry written just before a start request

localparam logic [3:0] WRITE_START_TID = 4'd6;
localparam int unsigned WRITE_START_STATION = 0;
localparam int unsigned WRITE_START_RING_EXP = 8;
localparam int unsigned WRITE_START_WIN = 16;
localparam int unsigned WRITE_START_LENGTH = 200;
localparam int unsigned WRITE_START_MSDUS = 3;
localparam logic [11:0] WRITE_START_SSN = 12'd1;
localparam int unsigned WRITE_START_SSN_STEP = 1000;
localparam int unsigned WRITE_START_STAGE_CYC = 30000;
localparam int unsigned WRITE_START_SETTLE_CYC = 20 * CYC_PER_US;
localparam int unsigned WRITE_START_WAIT_CYC = 200000;
localparam int unsigned WRITE_START_CALIBRATIONS = 2;
localparam int unsigned WRITE_START_MAX_OFFSET = 12;
localparam int unsigned WRITE_START_EXTRA_ROUNDS = 6;
localparam logic [15:0] WRITE_START_REG_EDCA_BK = 16'h0140;

// AIFSN 2, CWmin and CWmax 0 and no TXOP, so a start follows the idle medium by a fixed time
localparam logic [31:0] WRITE_START_EDCA = 32'h0000_0002;

int write_start_fd = 0;
int unsigned write_start_posted = 0;
int unsigned write_start_setup = 0;
logic [11:0] write_start_next_sn = '0;
longint write_start_lead = -1;
longint write_start_latency = -1;
bit write_start_abort = 1'b0;

// Register write watched for its handshake
bit write_start_armed = 1'b0;
logic [15:0] write_start_watch_addr = '0;
bit write_start_aw_seen = 1'b0;
bit write_start_w_seen = 1'b0;
longint write_start_take = -1;

// Data start requests, in order
longint write_start_requests[$];
bit write_start_request_prev = 1'b0;

// Note the cycle in which both halves of the watched write have been taken
always @(posedge clk) begin
  if (write_start_armed) begin
    if (host_reg_aw_valid && reg_host_aw_ready && host_reg_aw.addr == write_start_watch_addr)
      write_start_aw_seen = 1'b1;
    if (host_reg_w_valid && reg_host_w_ready) write_start_w_seen = 1'b1;
    if (write_start_aw_seen && write_start_w_seen) begin
      write_start_take  = cycle;
      write_start_armed = 1'b0;
    end
  end
end

// Note every rising start request that is not a response
always @(posedge clk) begin
  if (rst_n && mac_phy_txstart_valid && !write_start_request_prev && !mac_phy_txvector.sifs_start)
    write_start_requests.push_back(cycle);
  write_start_request_prev = rst_n && mac_phy_txstart_valid && !phy_mac_txstart_ready;
end

// Write a register and return the cycle in which the port took it
task automatic write_start_timed_write(input logic [15:0] addr, input logic [31:0] data,
                                       output longint taken);
  write_start_watch_addr = addr;
  write_start_aw_seen = 1'b0;
  write_start_w_seen = 1'b0;
  write_start_take = -1;
  write_start_armed = 1'b1;
  reg_write(addr, data);
  taken = write_start_take;
  if (taken < 0) begin
    fail($sformatf("write of %h answered without a handshake seen", addr));
    write_start_armed = 1'b0;
  end
endtask

// Reset, station 0, session 0 of TID 6 on ring 4, every category at CWmin 0
task automatic write_start_setup_run();
  int fd;
  phy_rate_t rate;
  rate = vht_rate(7, 1, BW_80, 1'b0, 1'b0);
  apply_reset($urandom_range(40, 8));
  basic_setup(32'd0);

  // Draw every backoff again from the new windows by changing the address and restoring it
  for (int ac = 0; ac < 4; ac++) reg_write(WRITE_START_REG_EDCA_BK + 16'(4 * ac), WRITE_START_EDCA);
  reg_write(REG_OWN_ADDR_LO, u_phy.mac_addr[31:0] ^ 32'h0000_0100);
  reg_write(REG_OWN_ADDR_LO, u_phy.mac_addr[31:0]);
  reg_write(REG_CTRL, CTRL_RX_ENABLE | CTRL_TX_ENABLE);

  station_setup(WRITE_START_STATION, u_phy.peer_addr, rate, MAX_MPDU_7991, 1'b0);
  session_entry_write(0, WRITE_START_STATION, WRITE_START_TID, WRITE_START_SSN, WRITE_START_WIN,
                      16'd0, 1'b1);
  ring_setup(4, TX_RING_BASE, WRITE_START_RING_EXP);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 8);
  u_phy.peer_open_session(WRITE_START_TID, WRITE_START_SSN);

  fd = $fopen({out_dir, "/tx_msdus.txt"}, "w");
  $fclose(fd);
  write_info($sformatf(
             "tx_session_write_start tid %0d ssn %0d win %0d msdus_per_round %0d",
             WRITE_START_TID,
             WRITE_START_SSN,
             WRITE_START_WIN,
             WRITE_START_MSDUS
             ));
  write_start_fd = $fopen({out_dir, "/write_start.txt"}, "w");
  $fwrite(write_start_fd, "SETUP %0d %0d\n", WRITE_START_SSN, cycle);
  write_start_posted = 0;
  write_start_setup = 0;
  write_start_next_sn = WRITE_START_SSN;
  write_start_lead = -1;
  write_start_latency = -1;
  write_start_abort = 1'b0;
  write_start_requests.delete();
endtask

// Queue MSDUs on the session ring and ring its doorbell
task automatic write_start_post(input int unsigned round, input int unsigned count);
  queue_logged(4, TX_RING_BASE, WRITE_START_RING_EXP, WRITE_START_STATION, WRITE_START_TID,
               KIND_QOS_DATA, write_start_posted, count, WRITE_START_LENGTH, 32'hC900_0000);
  write_start_posted += count;
  reg_write(ring_host_reg(4), 32'(write_start_posted));
  $fwrite(write_start_fd, "POST %0d %0d %0d %0d %0d\n", round, write_start_posted - count, count,
          cycle, write_start_setup);
endtask

// Load the new setup into the table window, short of its command
task automatic write_start_stage(input logic [11:0] ssn);
  tx_sess_entry_t entry;
  logic [127:0] data;
  longint posted;
  longint taken;
  entry = '0;
  entry.valid = 1'b1;
  entry.station = STA_W'(WRITE_START_STATION);
  entry.tid = WRITE_START_TID;
  entry.win_size = 7'(WRITE_START_WIN);
  entry.ssn = ssn;
  data = 128'(entry);

  // Time the first write, for the first command's estimate
  posted = cycle;
  write_start_timed_write(REG_TBL_TABLE, 32'(TBL_TX_SESS), taken);
  if (write_start_latency < 0) write_start_latency = taken - posted;
  reg_write(REG_TBL_INDEX, 32'd0);
  for (int i = 0; i < 4; i++) reg_write(16'(REG_TBL_DATA0 + 4 * i), data[32*i+:32]);
endtask

// Let the medium go idle on a slot multiple
task automatic write_start_free(output longint fall);
  while (cycle % longint'(SLOT_CYC) != 0) @(posedge clk);
  u_phy.cca_external = 0;
  fall = cycle;
endtask

// First data start request raised after a cycle, or -1
function automatic longint write_start_request_after(input longint after);
  foreach (write_start_requests[i]) begin
    if (write_start_requests[i] > after) return write_start_requests[i];
  end
  return -1;
endfunction

// Wait until every MSDU so far has completed, then let the air settle
task automatic write_start_drain(input int unsigned round);
  logic [127:0] last;
  logic [AXI_ADDR_W-1:0] slot;
  wait_completions(TX_CPL_BASE, write_start_posted, 1000000, $sformatf("round %0d", round),
                   longint'(WRITE_START_WAIT_CYC));
  slot = AXI_ADDR_W'(write_start_posted) - 1;
  last = peek128(TX_CPL_BASE + 16 * slot);
  if (!last[63]) write_start_abort = 1'b1;
  repeat (WRITE_START_SETTLE_CYC) @(posedge clk);
endtask

// A round without a write: the start request follows the idle medium by the lead
task automatic write_start_calibrate(input int unsigned round);
  longint fall;
  longint request;
  longint lead;
  u_phy.cca_external = 1;
  write_start_post(round, WRITE_START_MSDUS);
  write_start_next_sn += 12'(WRITE_START_MSDUS);
  repeat (WRITE_START_STAGE_CYC) @(posedge clk);
  write_start_stage(write_start_next_sn + 12'(WRITE_START_SSN_STEP));
  write_start_free(fall);
  request = write_start_request_after(fall);
  while (request < 0) begin
    @(posedge clk);
    request = write_start_request_after(fall);
    if (cycle - fall > longint'(WRITE_START_WAIT_CYC)) begin
      fail($sformatf(
           "calibration %0d: no start request within %0d cycles", round, WRITE_START_WAIT_CYC));
      write_start_abort = 1'b1;
      return;
    end
  end
  lead = request - fall;
  $fwrite(write_start_fd, "CAL %0d %0d %0d\n", round, fall, request);
  progress($sformatf(
           "calibration %0d: medium idle at cycle %0d, start request at %0d, %0d cycles later",
           round,
           fall,
           request,
           lead
           ));
  if (write_start_lead >= 0 && lead != write_start_lead)
    fail($sformatf(
         "calibration %0d: start request %0d cycles after the idle medium, %0d before",
         round,
         lead,
         write_start_lead
         ));
  write_start_lead = lead;
  write_start_drain(round);
endtask

// A round that takes the session write offset cycles before the predicted start request
task automatic write_start_round(input int unsigned round, input int unsigned offset,
                                 output int seen_offset);
  longint fall;
  longint predicted;
  longint post_at;
  longint taken;
  longint request;
  logic [11:0] new_ssn;
  logic [31:0] status;
  string seen;
  seen_offset = -1;

  // Stage the earlier setup's A-MPDU behind a busy medium
  u_phy.cca_external = 1;
  write_start_post(round, WRITE_START_MSDUS);
  new_ssn = write_start_next_sn + 12'(WRITE_START_SSN_STEP);
  repeat (WRITE_START_STAGE_CYC) @(posedge clk);
  write_start_stage(new_ssn);

  // Free the medium and post the command so that the port takes it offset cycles early
  write_start_free(fall);
  predicted = fall + write_start_lead;
  post_at   = predicted - longint'(offset) - write_start_latency;
  while (cycle < post_at) @(posedge clk);
  u_phy.peer_open_session(WRITE_START_TID, new_ssn);
  write_start_timed_write(REG_TBL_CMD, 32'h1, taken);
  write_start_latency = taken - post_at;
  seen_offset = int'(predicted - taken);

  // Wait for DONE
  do begin
    reg_read(REG_TBL_STATUS, status);
    if (cycle - taken > longint'(WRITE_START_WAIT_CYC)) begin
      fail($sformatf(
           "round %0d: session write not done within %0d cycles", round, WRITE_START_WAIT_CYC));
      write_start_abort = 1'b1;
      return;
    end
  end while (status[0] || !status[1]);
  if (status[2]) fail($sformatf("round %0d: session write refused", round));
  $fwrite(write_start_fd, "WRITE %0d %0d %0d %0d %0d %0d %0d %0d\n", round, offset, post_at, taken,
          cycle, new_ssn, fall, predicted);

  // Post the new setup's MSDUs and let every MSDU complete
  write_start_setup++;
  write_start_next_sn = new_ssn;
  write_start_post(round, WRITE_START_MSDUS);
  write_start_next_sn += 12'(WRITE_START_MSDUS);
  write_start_drain(round);

  request = write_start_request_after(taken - 1);
  if (request == predicted) seen = "a PPDU started at the predicted cycle";
  else seen = $sformatf("no start at the predicted cycle, the next at %0d", request);
  progress($sformatf(
           "round %0d: N %0d (asked %0d), TBL_CMD taken at cycle %0d, request predicted at %0d, %s",
           round,
           seen_offset,
           offset,
           taken,
           predicted,
           seen
           ));
endtask

// Session write taken 0 to 12 cycles before the start request of a staged A-MPDU
task automatic test_tx_session_write_start();
  bit reached[int];
  int seen;
  int unsigned round;
  int unsigned extra;
  int fd;
  logic [31:0] hw_index;
  watchdog_cycles = 4000000;
  write_start_setup_run();
  round = 0;

  // Measure the lead twice
  for (int unsigned c = 0; c < WRITE_START_CALIBRATIONS && !write_start_abort; c++) begin
    write_start_calibrate(round);
    round++;
  end

  // Sweep the offsets, then repeat any that the port timing missed
  for (int unsigned n = 0; n <= WRITE_START_MAX_OFFSET && !write_start_abort; n++) begin
    write_start_round(round, n, seen);
    reached[seen] = 1'b1;
    round++;
  end
  extra = 0;
  for (int unsigned n = 0; n <= WRITE_START_MAX_OFFSET && !write_start_abort; n++) begin
    while (extra < WRITE_START_EXTRA_ROUNDS && !write_start_abort) begin
      if (reached.exists(n)) break;
      write_start_round(round, n, seen);
      reached[seen] = 1'b1;
      round++;
      extra++;
    end
    if (!reached.exists(n)) fail($sformatf("no round took the write %0d cycles early", n));
  end
  if (write_start_abort) fail($sformatf("round %0d did not complete, sweep ended", round));

  // Dump the run for the checker
  reg_read(ring_host_reg(4) + 16'd4, hw_index);
  progress($sformatf(
           "%0d MSDUs posted in %0d rounds, consumer index %0d, %0d PSDUs sent",
           write_start_posted,
           round,
           hw_index[15:0],
           u_phy.psdus_sent
           ));
  write_info($sformatf(
             "msdus %0d rounds %0d hw_index %0d", write_start_posted, round, hw_index[15:0]));
  $fclose(write_start_fd);
  write_start_fd = 0;
  dump_region("tx_cpl.txt", TX_CPL_BASE, 256 * 16);
endtask
