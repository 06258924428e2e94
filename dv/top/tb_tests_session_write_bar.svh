// Session entry written just before a BlockAckReq request

localparam int unsigned WRITE_BAR_MSDUS = 3;
localparam int unsigned WRITE_BAR_OCTETS = 24;
localparam int unsigned WRITE_BAR_EXTRA_ROUNDS = 6;
localparam int unsigned WRITE_BAR_SETTLE_CYC = 20 * CYC_PER_US;
localparam int unsigned WRITE_BAR_WAIT_CYC = 400000;
localparam int unsigned WRITE_BAR_CPL_SLOTS = 1 << SWRITE_CPL_EXP;
localparam int WRITE_BAR_ANY_STATUS = -1;

// Offsets of the take before the predicted request, and the rounds that set up again behind it
localparam int WRITE_BAR_OFFSETS[18] = '{
    -2, -1, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 16, 1000, 10000
};
localparam int WRITE_BAR_BEHIND_OFFSETS[2] = '{1, 2};
localparam int unsigned WRITE_BAR_BEHIND_SNS[2] = '{3, 1};

longint write_bar_lead = -1;
longint write_bar_data_lead = -1;
logic [11:0] write_bar_next_sn = '0;
int unsigned write_bar_checked = 0;
bit write_bar_abort = 1'b0;

// Expected completion of each posted MSDU, by ring index
logic [11:0] write_bar_sn[int];
int write_bar_status[int];
int unsigned write_bar_round_of[int];
int unsigned write_bar_seen[int];

// Start requests that are not responses: BlockAckReqs by their TXVECTOR, data PPDUs apart
longint write_bar_rise[$];
longint write_bar_taken[$];
int write_bar_tid[$];
int write_bar_ssn[$];
longint write_bar_data_rise[$];
bit write_bar_pending = 1'b0;
bit write_bar_pending_bar = 1'b0;

always @(posedge clk) begin
  if (!rst_n) begin
    write_bar_pending = 1'b0;
    write_bar_pending_bar = 1'b0;
  end else begin
    // Note each rising request
    if (mac_phy_txstart_valid && !write_bar_pending && !mac_phy_txvector.sifs_start) begin
      write_bar_pending_bar = mac_phy_txvector.rate.format == FMT_NON_HT &&
          int'(mac_phy_txvector.psdu_length) == WRITE_BAR_OCTETS;
      if (write_bar_pending_bar) begin
        write_bar_rise.push_back(cycle);
        write_bar_taken.push_back(-1);
        write_bar_tid.push_back(-1);
        write_bar_ssn.push_back(-1);
      end else begin
        write_bar_data_rise.push_back(cycle);
      end
    end

    // Note the PHY's take of a BlockAckReq request
    if (mac_phy_txstart_valid && phy_mac_txstart_ready && write_bar_pending_bar &&
        write_bar_taken.size() != 0)
      write_bar_taken[$] = cycle;

    // Read the TID and SSN of a BlockAckReq from its PSDU
    if (phy_mac_txend && u_phy.tx_psdu.size() == WRITE_BAR_OCTETS && u_phy.tx_psdu[0] == 8'h84 &&
        write_bar_taken.size() != 0 && write_bar_taken[$] >= 0) begin
      write_bar_tid[$] = int'(u_phy.tx_psdu[17][7:4]);
      write_bar_ssn[$] = int'({u_phy.tx_psdu[19], u_phy.tx_psdu[18][7:4]});
    end
    if (!mac_phy_txstart_valid || phy_mac_txstart_ready) write_bar_pending_bar = 1'b0;
    write_bar_pending = mac_phy_txstart_valid && !phy_mac_txstart_ready;
  end
end

// Post MSDUs on the session ring with the SN and status each must complete with
task automatic write_bar_post(input int unsigned round, input logic [11:0] first_sn,
                              input int status);
  for (int unsigned i = 0; i < WRITE_BAR_MSDUS; i++) begin
    write_bar_sn[swrite_posted[0]+i] = first_sn + 12'(i);
    write_bar_status[swrite_posted[0]+i] = status;
    write_bar_round_of[swrite_posted[0]+i] = round;
  end
  swrite_post(round, 0, WRITE_BAR_MSDUS);
endtask

// Wait for every completion, then for a quiet medium
task automatic write_bar_drain(input int unsigned round);
  longint start;
  longint last;
  logic [127:0] entry;
  wait_completions(TX_CPL_BASE, swrite_posted[0], 4000000, $sformatf("round %0d", round),
                   longint'(WRITE_BAR_WAIT_CYC));
  entry = peek128(TX_CPL_BASE + 16 * AXI_ADDR_W'(swrite_posted[0] - 1));
  if (!entry[63]) write_bar_abort = 1'b1;
  start = cycle;
  forever begin
    last = u_phy.last_txend_cycle > u_phy.last_rxend_cycle ? u_phy.last_txend_cycle :
        u_phy.last_rxend_cycle;
    if (!u_phy.tx_active && !u_phy.rx_active && !mac_phy_txstart_valid &&
        cycle - last > longint'(WRITE_BAR_SETTLE_CYC))
      break;
    if (cycle - start > longint'(WRITE_BAR_WAIT_CYC)) begin
      fail($sformatf("round %0d: the medium did not settle within %0d cycles", round,
                     WRITE_BAR_WAIT_CYC));
      write_bar_abort = 1'b1;
      break;
    end
    repeat (64) @(posedge clk);
  end
endtask

// Check the completions written since the last check against the posted MSDUs
function automatic void write_bar_check_completions(input int unsigned round);
  for (int unsigned slot = write_bar_checked; slot < swrite_posted[0]; slot++) begin
    logic [127:0] entry;
    int unsigned index;
    entry = peek128(TX_CPL_BASE + 16 * AXI_ADDR_W'(slot));
    if (!entry[63]) continue;
    index = int'(entry[15:0]);
    if (entry[31:16] != 16'hD000 || !write_bar_sn.exists(index)) begin
      fail($sformatf("round %0d: completion slot %0d names cookie %h, never posted", round, slot,
                     entry[31:0]));
      continue;
    end
    write_bar_seen[index] = write_bar_seen.exists(index) ? write_bar_seen[index] + 1 : 1;
    if (write_bar_seen[index] > 1)
      fail($sformatf("round %0d: MSDU %0d completed a second time in slot %0d", round, index, slot
           ));
    if (entry[43:32] != write_bar_sn[index] || int'(entry[60:52]) != 4 || entry[79:64] != 16'd1)
      fail($sformatf(
           "round %0d: MSDU %0d completed with SN %0d ring %0d msdus %0d, expected SN %0d ring 4 msdus 1",
           round,
           index,
           entry[43:32],
           entry[60:52],
           entry[79:64],
           write_bar_sn[index]
           ));
    if (write_bar_status[index] != WRITE_BAR_ANY_STATUS && int'(entry[47:44]) != write_bar_status[index])
      fail($sformatf(
           "round %0d: MSDU %0d (SN %0d, posted in round %0d) completed with status %0d, expected %0d",
           round,
           index,
           write_bar_sn[index],
           write_bar_round_of[index],
           entry[47:44],
           write_bar_status[index]
           ));
  end
  write_bar_checked = swrite_posted[0];
endfunction

// Describe the BlockAckReq requests of a round against a reference cycle
function automatic string write_bar_signed(input longint value);
  return $sformatf("%s%0d", value >= 0 ? "+" : "", value);
endfunction

function automatic string write_bar_requests_text(input int first, input longint taken);
  string text;
  text = "";
  for (int i = first; i < write_bar_rise.size(); i++) begin
    text = {
      text,
      $sformatf(
          " [rise %s, %s, SSN %0d]",
          write_bar_signed(write_bar_rise[i] - taken),
          write_bar_taken[i] < 0 ? "withdrawn" : {"taken ", write_bar_signed(write_bar_taken[i] - taken)},
          write_bar_ssn[i]
      )
    };
  end
  return text == "" ? " none" : text;
endfunction

// One round: three MSDUs staged behind a busy medium, their A-MPDU left unanswered, and with
// write set, the entry written so that the port takes TBL_CMD offset cycles before the
// predicted BlockAckReq request. behind 0 sets the session up 1,000 SNs on, any other value that
// many SNs before the stale BlockAckReq's SSN.
task automatic write_bar_round(input int unsigned round, input bit write, input int offset,
                               input int unsigned behind, output int seen, output bit aimed);
  longint fall;
  longint predicted;
  longint post_at;
  longint taken;
  logic [11:0] old_first;
  logic [11:0] new_ssn;
  logic [31:0] status;
  int first_bar;
  int first_data;
  bit legal_stale;
  string verdict;
  seen  = 0;
  aimed = 1'b0;

  // Stage the earlier setup's A-MPDU behind a busy medium
  u_phy.cca_external = 1;
  old_first = write_bar_next_sn;
  write_bar_post(round, old_first, write ? int'(TXS_RETRY_LIMIT) : int'(TXS_OK));
  write_bar_next_sn += 12'(WRITE_BAR_MSDUS);
  new_ssn = behind == 0 ? old_first + 12'(SWRITE_SSN_STEP) : old_first - 12'(behind);
  repeat (SWRITE_STAGE_CYC) @(posedge clk);
  swrite_stage(0, new_ssn);

  // Free the medium on a slot boundary, with the A-MPDU's block ack lost
  u_phy.lost_response_psdus.push_back(u_phy.psdus_sent);
  first_bar  = write_bar_rise.size();
  first_data = write_bar_data_rise.size();
  while (cycle % longint'(SLOT_CYC) != 0) @(posedge clk);
  u_phy.cca_external = 0;
  fall = cycle;
  predicted = fall + write_bar_lead;

  if (!write) begin
    // Measure the time from the idle medium to the BlockAckReq request
    while (write_bar_rise.size() == first_bar) begin
      @(posedge clk);
      if (cycle - fall > longint'(WRITE_BAR_WAIT_CYC)) begin
        fail($sformatf("round %0d: no BlockAckReq request within %0d cycles of the idle medium",
                       round, WRITE_BAR_WAIT_CYC));
        write_bar_abort = 1'b1;
        return;
      end
    end
    if (write_bar_lead >= 0 && write_bar_rise[first_bar] - fall != write_bar_lead)
      fail($sformatf(
           "round %0d: BlockAckReq request %0d cycles after the idle medium, %0d in calibration",
           round,
           write_bar_rise[first_bar] - fall,
           write_bar_lead
           ));
    write_bar_lead = write_bar_rise[first_bar] - fall;
    write_bar_data_lead = write_bar_data_rise.size() > first_data ?
        write_bar_data_rise[first_data] - fall : -1;
    progress($sformatf(
             "round %0d: no write, A-MPDU request %0d and BlockAckReq request %0d cycles after the idle medium at %0d",
             round,
             write_bar_data_lead,
             write_bar_lead,
             fall
             ));
    write_bar_drain(round);
    if (write_bar_rise.size() != first_bar + 1 || write_bar_taken[first_bar] < 0 ||
        write_bar_tid[first_bar] != int'(SWRITE_TIDS[0]) || write_bar_ssn[first_bar] != int'(old_first))
      fail($sformatf(
           "round %0d: BlockAckReq requests:%s, expected one on air for TID %0d with SSN %0d",
           round,
           write_bar_requests_text(first_bar, fall),
           SWRITE_TIDS[0],
           old_first
           ));
  end else begin
    // Post the command so that the port takes it offset cycles before the predicted request
    post_at = predicted - longint'(offset) - write_start_latency;
    while (cycle < post_at) @(posedge clk);
    write_start_timed_write(REG_TBL_CMD, 32'h1, taken);
    u_phy.peer_open_session(SWRITE_TIDS[0], new_ssn);
    write_start_latency = taken - post_at;
    seen = int'(predicted - taken);

    // Wait for DONE
    do begin
      reg_read(REG_TBL_STATUS, status);
      if (cycle - taken > longint'(WRITE_BAR_WAIT_CYC)) begin
        fail($sformatf("round %0d: session write not done within %0d cycles", round,
                       WRITE_BAR_WAIT_CYC));
        write_bar_abort = 1'b1;
        return;
      end
    end while (status[0] || !status[1]);
    if (status[2]) fail($sformatf("round %0d: session write refused", round));
    $fwrite(swrite_fd, "WRITE %0d 0 %0d %0d %0d %0d N %0d\n", round, new_ssn, taken, cycle,
            taken - (predicted - longint'(offset)), seen);

    // A BlockAckReq that has risen by the take goes on air and may move the peer's window
    legal_stale = 1'b0;
    for (int i = first_bar; i < write_bar_rise.size(); i++)
      if (write_bar_rise[i] <= taken) legal_stale = 1'b1;

    // Send three MSDUs of the new setup, which the peer answers
    write_bar_next_sn = new_ssn;
    write_bar_post(round, new_ssn, behind != 0 && legal_stale ? WRITE_BAR_ANY_STATUS : int'(TXS_OK));
    write_bar_next_sn += 12'(WRITE_BAR_MSDUS);
    write_bar_drain(round);

    // No BlockAckReq request may rise after the take
    for (int i = first_bar; i < write_bar_rise.size(); i++) begin
      if (write_bar_rise[i] > taken) begin
        fail($sformatf(
             "round %0d: TBL_CMD taken %0d cycles before the predicted BlockAckReq request (SSN %0d to %0d), a BlockAckReq request rose %0d cycles after the take and was %s with SSN %0d, expected none after the take",
             round,
             seen,
             old_first,
             new_ssn,
             write_bar_rise[i] - taken,
             write_bar_taken[i] < 0 ? "withdrawn" :
                 $sformatf("taken by the PHY %0d cycles after the take", write_bar_taken[i] - taken),
             write_bar_ssn[i]
             ));
      end else if (write_bar_taken[i] < 0) begin
        fail($sformatf(
             "round %0d: a BlockAckReq request rose %0d cycles before the take and was withdrawn, expected on air",
             round,
             taken - write_bar_rise[i]
             ));
      end
    end

    // Check the aim: the A-MPDU as calibrated, and a BlockAckReq that went on air where predicted
    aimed = write_bar_data_rise.size() > first_data &&
        write_bar_data_rise[first_data] - fall == write_bar_data_lead;
    for (int i = first_bar; i < write_bar_rise.size(); i++)
      if (write_bar_rise[i] <= taken && write_bar_rise[i] != predicted) aimed = 1'b0;
    verdict = aimed ? "" : ", the round left the calibrated timing so its N is not counted";
    progress($sformatf(
             "round %0d: N %0d (asked %0d), new SSN %0d, BlockAckReq requests:%s%s",
             round,
             seen,
             offset,
             new_ssn,
             write_bar_requests_text(first_bar, taken),
             verdict
             ));
  end
  write_bar_check_completions(round);
endtask

// Session write taken around the request of a BlockAckReq that follows an unanswered A-MPDU
task automatic test_tx_session_write_bar();
  bit reached[int];
  int seen;
  bit aimed;
  int unsigned round;
  int unsigned extra;
  logic [127:0] entry;
  watchdog_cycles = 12000000;
  swrite_setup("tx_session_write_bar", 1, 0, 16'hFFFF, 64);
  write_bar_next_sn = swrite_ssn[0];
  write_start_latency = 1;
  write_bar_lead = -1;
  write_bar_checked = 0;
  write_bar_abort = 1'b0;
  round = 0;

  // Measure the lead
  write_bar_round(round, 1'b0, 0, 0, seen, aimed);
  round++;

  // Sweep the offsets
  foreach (WRITE_BAR_OFFSETS[k]) begin
    if (write_bar_abort) break;
    write_bar_round(round, 1'b1, WRITE_BAR_OFFSETS[k], 0, seen, aimed);
    if (aimed) reached[seen] = 1'b1;
    round++;
  end

  // Repeat any offset that the port timing missed
  extra = 0;
  foreach (WRITE_BAR_OFFSETS[k]) begin
    while (extra < WRITE_BAR_EXTRA_ROUNDS && !write_bar_abort && !reached.exists(WRITE_BAR_OFFSETS[k])
        ) begin
      write_bar_round(round, 1'b1, WRITE_BAR_OFFSETS[k], 0, seen, aimed);
      if (aimed) reached[seen] = 1'b1;
      round++;
      extra++;
    end
    if (!reached.exists(WRITE_BAR_OFFSETS[k]))
      fail($sformatf("no round took the write %0d cycles before the request", WRITE_BAR_OFFSETS[k]));
  end

  // Set the session up again behind the stale SSN, with the take just before the request
  foreach (WRITE_BAR_BEHIND_OFFSETS[b]) begin
    aimed = 1'b0;
    for (int attempt = 0; attempt < 2 && !write_bar_abort && !(aimed && seen >= 1); attempt++) begin
      write_bar_round(round, 1'b1, WRITE_BAR_BEHIND_OFFSETS[b], WRITE_BAR_BEHIND_SNS[b], seen, aimed);
      round++;
    end
    if (!(aimed && seen >= 1))
      fail($sformatf("no round set the session up %0d SNs behind with the take before the request",
                     WRITE_BAR_BEHIND_SNS[b]));
  end

  // End with a round without a write, which must repeat the calibration
  if (!write_bar_abort) write_bar_round(round, 1'b0, 0, 0, seen, aimed);
  if (write_bar_abort) fail($sformatf("round %0d did not complete, the sweep ended", round));
  entry = peek128(TX_CPL_BASE + 16 * AXI_ADDR_W'(swrite_posted[0]));
  if (entry[63]) fail($sformatf("completion slot %0d written, past the last MSDU", swrite_posted[0]));
  foreach (write_bar_sn[index])
    if (!write_bar_seen.exists(index))
      fail($sformatf("MSDU %0d (round %0d) never completed", index, write_bar_round_of[index]));
  progress($sformatf("%0d MSDUs in %0d rounds, %0d PSDUs sent", swrite_posted[0], round + 1,
                     u_phy.psdus_sent));
  $fclose(swrite_fd);
  swrite_fd = 0;
  dump_region("tx_cpl.txt", TX_CPL_BASE, WRITE_BAR_CPL_SLOTS * 16);
endtask
