// Counters around a withdrawn RTS

localparam logic [15:0] SWCOUNT_REG_LATE_START = 16'h052C;
localparam logic [15:0] SWCOUNT_REG_CATEGORY = 16'h0600;
localparam int unsigned SWCOUNT_KINDS = 5;
localparam int unsigned SWCOUNT_VALUES = 1 + SWCOUNT_KINDS * AC_NUM;
localparam int unsigned SWCOUNT_KIND_TXOP_WON = 0;
localparam int SWCOUNT_EXACT_MAX = 12;

// Start requests of a round at the PHY port
bit swcount_on = 1'b0;
logic swcount_pending = 1'b0;
logic swcount_watch_prev = 1'b0;
longint swcount_seen_free = 0;
longint swcount_rises[$];
bit swcount_rise_sifs[$];
int unsigned swcount_taken_open = 0;
int unsigned swcount_taken_sifs = 0;
int unsigned swcount_withdrawn = 0;
logic [31:0] swcount_last[SWCOUNT_VALUES];

always @(posedge clk) begin
  swcount_watch_prev <= swrite_watch;
  swcount_pending <= mac_phy_txstart_valid && !phy_mac_txstart_ready;
  if (swcount_on && swrite_watch) begin
    if (!swcount_watch_prev) swcount_seen_free = cycle;
    if (mac_phy_txstart_valid && !swcount_pending) begin
      swcount_rises.push_back(cycle);
      swcount_rise_sifs.push_back(mac_phy_txvector.sifs_start);
    end
    if (mac_phy_txstart_valid && phy_mac_txstart_ready) begin
      if (mac_phy_txvector.sifs_start) swcount_taken_sifs++;
      else swcount_taken_open++;
    end
    if (swcount_pending && !mac_phy_txstart_valid) swcount_withdrawn++;
  end
end

function automatic string swcount_name(input int unsigned index);
  string kinds[SWCOUNT_KINDS];
  string acs[AC_NUM];
  kinds = '{"CNT_TXOP_WON", "CNT_COLLISION", "CNT_RTS_FAIL", "CNT_RESP_TIMEOUT", "CNT_FOREIGN"};
  acs   = '{"AC_BK", "AC_BE", "AC_VI", "AC_VO"};
  if (index == 0) return "CNT_LATE_START";
  return $sformatf("%s(%s)", kinds[(index-1)/AC_NUM], acs[(index-1)%AC_NUM]);
endfunction

// Read CNT_LATE_START and every per-category counter
task automatic swcount_read(output logic [31:0] values[SWCOUNT_VALUES]);
  reg_read(SWCOUNT_REG_LATE_START, values[0]);
  for (int kind = 0; kind < int'(SWCOUNT_KINDS); kind++) begin
    for (int ac = 0; ac < AC_NUM; ac++) begin
      reg_read(16'(SWCOUNT_REG_CATEGORY + 16 * kind + 4 * ac), values[1+AC_NUM*kind+ac]);
    end
  end
endtask

// One round of the session write sweep, with the counters read around it
task automatic swcount_round(input int unsigned round, input swrite_place_t place,
                             input int aimed_lead);
  int unsigned counts[2];
  logic [31:0] opening[SWCOUNT_VALUES];
  logic [31:0] closing[SWCOUNT_VALUES];
  logic [31:0] delta[SWCOUNT_VALUES];
  logic [31:0] want[SWCOUNT_VALUES];
  int unsigned responses;
  int unsigned opened;
  int unsigned late_rises;
  longint take;
  longint freed;
  longint lead;
  string seen;
  string names[SWCOUNT_VALUES];

  // Read the counters before the round, unchanged since the last read on a quiet medium
  foreach (names[i]) names[i] = swcount_name(i);
  counts = '{3, 0};
  swcount_read(opening);
  foreach (opening[i]) begin
    if (opening[i] != swcount_last[i])
      fail($sformatf(
           "round %0d: %s reads %0d at the start, %0d at the end of the last round",
           round,
           names[i],
           opening[i],
           swcount_last[i]
           ));
  end

  // Run the round and watch its start requests
  swcount_rises.delete();
  swcount_rise_sifs.delete();
  swcount_taken_open = 0;
  swcount_taken_sifs = 0;
  swcount_withdrawn = 0;
  responses = u_phy.responses_sent;
  swcount_on = 1'b1;
  swrite_round(round, counts, 0, 0, place);
  swcount_on = 1'b0;
  if (swrite_abort) return;
  swcount_read(closing);
  swcount_last = closing;
  foreach (closing[i]) delta[i] = closing[i] - opening[i];

  // Derive the expected counts from what rose and was taken at the PHY port
  opened = 0;
  seen   = "";
  freed  = swcount_seen_free - swcount_seen_free % SWRITE_SLOT_CYC;
  foreach (swcount_rises[i]) begin
    if (!swcount_rise_sifs[i]) opened++;
    seen = {
      seen, $sformatf(" %s+%0d", swcount_rise_sifs[i] ? "sifs" : "open", swcount_rises[i] - freed)
    };
  end
  want = '{default: '0};
  want[0] = swcount_withdrawn;
  want[1+AC_NUM*SWCOUNT_KIND_TXOP_WON+AC_VO] = opened;
  if (u_phy.responses_sent - responses != swcount_taken_open + swcount_taken_sifs)
    fail($sformatf(
         "round %0d: the peer answered %0d of %0d PPDUs taken, the test needs every one",
         round,
         u_phy.responses_sent - responses,
         swcount_taken_open + swcount_taken_sifs
         ));
  if (swcount_withdrawn != 0)
    fail($sformatf(
         "round %0d: %0d start requests fell untaken on an idle medium", round, swcount_withdrawn));

  // Check the take against the calibrated RTS request
  if (place.anchor != SWRITE_AT_NONE) begin
    take = swrite_aw_take > swrite_w_take ? swrite_aw_take : swrite_w_take;
    lead = freed + swrite_cal[swrite_key(SWRITE_AT_REQ, 0)] - take;
    late_rises = 0;
    foreach (swcount_rises[i]) if (swcount_rises[i] > take) late_rises++;
    if (late_rises != 0)
      fail($sformatf(
           "round %0d: %0d requests of the earlier setup rose after the take at %0d",
           round,
           late_rises,
           take
           ));
    if (lead != aimed_lead && (aimed_lead <= SWCOUNT_EXACT_MAX && aimed_lead >= -SWCOUNT_EXACT_MAX))
      fail($sformatf(
           "round %0d: take landed %0d cycles before the RTS request, aimed at %0d",
           round,
           lead,
           aimed_lead
           ));
    progress($sformatf(
             "round %0d: take %0d cycles before the RTS request, requests:%s",
             round,
             lead,
             seen == "" ? " none" : seen
             ));
  end else begin
    if (opened != 1 || swcount_rises.size() != 2 || swcount_taken_sifs != 1)
      fail($sformatf(
           "round %0d: %0d requests (%0d opening), model an RTS and then the A-MPDU",
           round,
           swcount_rises.size(),
           opened
           ));
    progress(
        $sformatf(
        "round %0d: no write, requests from the free medium:%s", round, seen == "" ? " none" : seen
        ));
  end

  // Compare every counter with what went on air
  foreach (delta[i]) begin
    if (delta[i] != want[i])
      fail($sformatf(
           "round %0d: %s rose by %0d, model %0d (%0d rose, %0d opening, %0d taken)",
           round,
           names[i],
           delta[i],
           want[i],
           swcount_rises.size(),
           opened,
           swcount_taken_open + swcount_taken_sifs
           ));
  end
  $fwrite(swrite_fd, "COUNT %0d %0d %0d %0d %0d\n", round, delta[0],
          delta[1+AC_NUM*SWCOUNT_KIND_TXOP_WON+AC_VO], opened, swcount_withdrawn);
  progress($sformatf(
           "round %0d: CNT_TXOP_WON(AC_VO) %0d, CNT_LATE_START %0d",
           round,
           delta[1+AC_NUM*SWCOUNT_KIND_TXOP_WON+AC_VO],
           delta[0]
           ));
endtask

// Entry written from far ahead of an RTS request to just after it
task automatic test_tx_session_write_rts_count();
  int leads[$];
  swrite_place_t none;
  int unsigned round;
  watchdog_cycles = 6000000;
  none = '{SWRITE_AT_NONE, 0, 0};

  // Aim the far takes first, so the command latency is known before the near ones
  leads = '{5000, 300, 32, 16};
  for (int lead = SWCOUNT_EXACT_MAX; lead >= -2; lead--) leads.push_back(lead);
  swrite_setup("tx_session_write_rts_count", 1, 0, 16'd100, 64);
  swcount_last = '{default: '0};
  swcount_round(0, none, 0);
  round = 1;
  foreach (leads[i]) begin
    if (swrite_abort) break;
    swcount_round(round, '{SWRITE_AT_REQ, 0, -leads[i]}, leads[i]);
    round++;
  end
  if (!swrite_abort) swcount_round(round, none, 0);
  if (swrite_abort) fail("a round did not complete, the sweep ended");
  progress($sformatf("%0d MSDUs posted, %0d PSDUs sent", swrite_posted[0], u_phy.psdus_sent));
  $fwrite(swrite_fd, "END %0d %0d %0d\n", swrite_posted[0], swrite_posted[1], cycle);
  $fclose(swrite_fd);
  swrite_fd = 0;
  dump_region("tx_cpl.txt", TX_CPL_BASE, (1 << SWRITE_CPL_EXP) * 16);
endtask
