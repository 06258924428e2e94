// Counters checked against the model's count of the same events

localparam logic [15:0] CMODEL_REG_ECC_SCRUB = 16'h0150;
localparam logic [15:0] CMODEL_REG_ECC_INJECT = 16'h0154;
localparam logic [15:0] CMODEL_REG_ECC_LOG = 16'h0418;
localparam logic [15:0] CMODEL_REG_ECC_COUNTS = 16'h0540;
localparam logic [15:0] CMODEL_REG_ECC_LOST = 16'h0544;
localparam int unsigned CMODEL_SINGLE_PLANTS = 8;
localparam int unsigned CMODEL_DOUBLE_PLANTS = 2;

// Append a line to the test's event log
function automatic void cmodel_log(input string text);
  int fd;
  fd = $fopen({out_dir, "/cmodel.txt"}, "a");
  $fwrite(fd, "%s\n", text);
  $fclose(fd);
endfunction

// Retry-limit drops of session MPDUs: the peer loses SNs 2 and 5 every time
task automatic test_cnt_drop_session();
  watchdog_cycles = 6000000;
  count_drops_setup("cnt_drop_session", 16'd0);
  reg_write(REG_RETRY_LIMIT, 32'h0000_0303);
  u_phy.peer_lose_sns = '{2, 5};
  write_info("retry_limit 3 drop_always 2 5");
  progress("eight MSDUs on AC_BE, retry limit 3, the peer loses SNs 2 and 5 every time");
  count_queue(4, TX_RING_BASE, COUNT_LIMIT_TID, 0, 8, "drop");
  reg_write(ring_host_reg(4), 32'd8);
  wait_completions(TX_CPL_BASE, 8, 4000000, "transmit completions", 2000000);

  // Let the BlockAckReq that follows the drops be answered
  repeat (700 * CYC_PER_US) @(posedge clk);
  u_phy.peer_lose_sns.delete();
  dump_region("tx_cpl.txt", TX_CPL_BASE, 8 * 16);
  regs_dump_counters("counters.txt");
endtask

// Read the staging error counts and empty the error log into the event log
task automatic cmodel_ecc_snapshot(input string label);
  logic [31:0] counts;
  logic [31:0] lost;
  logic [31:0] record;
  int unsigned records;
  reg_read(CMODEL_REG_ECC_COUNTS, counts);
  reg_read(CMODEL_REG_ECC_LOST, lost);
  cmodel_log($sformatf("COUNTS %s %0d %0d %0d", label, counts[15:0], counts[31:16], lost[15:0]));
  records = 0;
  do begin
    reg_read(CMODEL_REG_ECC_LOG, record);
    if (record[31]) begin
      cmodel_log($sformatf("RECORD %s %h", label, record));
      records++;
    end
  end while (record[31] && records < 32);
  progress($sformatf("%s: ECC_COUNTS %h, ECC_LOST %0d, %0d log records", label, counts, lost[15:0],
                     records));
endtask

// Send one logged A-MPDU of count MPDUs from SN sn0 and collect its MPDUs
task automatic cmodel_ecc_ppdu(input logic [11:0] sn0, input int unsigned count,
                               ref octets_t all[$]);
  phy_rate_t rate;
  octets_t psdu;
  octets_t mpdus[$];
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  build_rx_ampdu(rate, count, sn0, 600, 1200, psdu, mpdus);
  rx_exchange(rate, psdu, 1'b1);
  foreach (mpdus[i]) all.push_back(mpdus[i]);
endtask

// Planted staging errors found by the scrub while the drain waits, then by the drain
task automatic test_cnt_ecc_model();
  octets_t all[$];
  int unsigned sn;
  watchdog_cycles = 3000000;
  rx_setup(64, 6, 12'd0);
  u_phy.peer_answers = 1'b0;
  clear_file("cmodel.txt");
  reg_write(CMODEL_REG_ECC_SCRUB, 32'd0);
  write_info($sformatf("cnt_ecc_model mac %h peer %h ssn 0 hole_us 2000 buffer_words %0d",
                       u_phy.mac_addr, u_phy.peer_addr, SMALL_BUILD ? 4096 : 16384));
  repeat (5000) @(posedge clk);
  cmodel_ecc_snapshot("start");

  // Hold every host write, so the drain stops in the first A-MPDU
  progress("host memory stops taking requests, first A-MPDU");
  u_mem.ready_percent = 0;
  sn = 0;
  cmodel_ecc_ppdu(12'(sn), 4, all);
  sn += 4;

  // One single-bit error in the first word written of each later A-MPDU
  for (int k = 0; k < CMODEL_SINGLE_PLANTS; k++) begin
    reg_write(CMODEL_REG_ECC_INJECT, 32'h1);
    cmodel_log($sformatf("PLANT single scrub %0d", sn));
    cmodel_ecc_ppdu(12'(sn), 2, all);
    sn += 2;
  end

  // Scrub every word several times while nothing drains, then stop the scrub
  progress("scrub at one word a cycle while the drain waits");
  reg_write(CMODEL_REG_ECC_SCRUB, 32'd1);
  repeat (5 * (SMALL_BUILD ? 4096 : 16384) + 20000) @(posedge clk);
  reg_write(CMODEL_REG_ECC_SCRUB, 32'd0);
  repeat (2000) @(posedge clk);
  cmodel_ecc_snapshot("scrub");
  u_mem.ready_percent = 80;
  wait_completions(RX_CPL_BASE, sn, 600000, "completions after the scrub");

  // Double-bit errors found by the drain, with the scrub stopped
  progress("two double-bit errors read by the drain");
  for (int k = 0; k < CMODEL_DOUBLE_PLANTS; k++) begin
    reg_write(CMODEL_REG_ECC_INJECT, 32'h3);
    cmodel_log($sformatf("PLANT double port %0d", sn));
    cmodel_ecc_ppdu(12'(sn), 2, all);
    sn += 2;
  end
  wait_completions(RX_CPL_BASE, sn, 600000, "all completions");
  repeat (5000) @(posedge clk);
  cmodel_ecc_snapshot("drain");
  cmodel_log($sformatf("MPDUS %0d", sn));
  crypto_dump_rx(sn);
  regs_dump_counters("counters.txt");
endtask

// Protected session MPDUs too short for their security header and MIC, and MIC failures
task automatic test_cnt_mic_short();
  phy_rate_t rate;
  keys_slot_t ccmp;
  keys_slot_t gcmp;
  keys_slot_t seal_key;
  octets_t plain[$];
  octets_t sealed[$];
  longint pns[$];
  int unsigned ids[$];
  int unsigned flags[$];
  int unsigned bodies[5];
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  crypto_rx_setup(12'd0, CRYPTO_CCMP, 2'd0, rate, ccmp);
  clear_file("kinds_sent.txt");
  kinds_key_write(crypto_pairwise_slot(CRYPTO_STATION, 2'd1), CRYPTO_GCMP, 48'd1, 1'b0, gcmp);

  // SN 0 good, SN 1 with no data octet, SN 2 a corrupt MIC, SN 3 one data octet and an 8-octet
  // MIC under the GCMP-256 slot, SN 4 good
  bodies = '{120, 0, 90, 1, 150};
  for (int i = 0; i < 5; i++) begin
    octets_t frame;
    octets_t one[$];
    octets_t one_sealed[$];
    longint one_pn[$];
    int unsigned one_id[$];
    int unsigned one_flags[$];
    frame = kinds_qos_header(u_phy.mac_addr, u_phy.peer_addr, 12'(i), RX_TID, 1'b0);
    for (int k = 0; k < bodies[i]; k++) frame.push_back(8'(i * 13 + k));
    seal_key = ccmp;
    one = '{frame};
    one_pn = '{longint'(10 + i)};
    one_id = '{i == 3 ? 1 : 0};
    one_flags = '{i == 2 ? CRYPTO_SEAL_CORRUPT_MIC : KINDS_SEAL_NONE};
    kinds_seal(seal_key, one, one_pn, one_id, one_flags, one_sealed);
    kinds_log(i == 3 ? "gcmp_short" : i == 1 ? "ccmp_short" : i == 2 ? "bad_mic" : "good",
              12'(i), 10 + i, 1'b0, frame);
    sealed.push_back(one_sealed[0]);
  end
  progress("A-MPDU of SNs 0 to 4: good, too short, corrupt MIC, short for GCMP-256, good");
  rx_exchange(rate, kinds_psdu(rate, sealed), 1'b1);
  wait_completions(RX_CPL_BASE, 5, 400000, "receive completions");
  repeat (5000) @(posedge clk);
  crypto_dump_rx(5);
  regs_dump_counters("counters.txt");
endtask

// MPDUs cut by an early receive end right after their delimiter, with and without host buffers
task automatic test_cnt_rx_cut();
  phy_rate_t rate;
  int unsigned cut_at;
  octets_t psdu;
  octets_t mpdu;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 2000000;
  apply_reset($urandom_range(40, 8));
  clear_file("cnt_air.txt");
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  rx_session_setup(0, 1, RX_TID, 12'd0, 16'd2000);
  rx_rings_setup(4, 2);
  u_phy.peer_answers = 1'b0;
  write_info($sformatf("cnt_rx_cut mac %h peer %h station 1 tid %0d ssn 0 buffers 2",
                       u_phy.mac_addr, u_phy.peer_addr, RX_TID));

  // A whole MPDU whose subframe ends 4 octets into a beat, then the next delimiter fills that
  // beat, and the reception ends there with an error. The cut MPDUs carry SNs never completed.
  for (int round = 0; round < 3; round++) begin
    psdu.delete();
    mpdu = qos_data_frame(u_phy.mac_addr, u_phy.peer_addr, 12'(round), RX_TID, 106, 8'(round));
    push_subframe(psdu, mpdu, 1'b0);
    if (psdu.size() % 8 != 4) fail($sformatf("first subframe ends at octet %0d", psdu.size()));
    cut_at = psdu.size() + 4;
    mpdu = qos_data_frame(u_phy.mac_addr, u_phy.peer_addr, 12'(100 + round), RX_TID, 200, 8'(7));
    push_subframe(psdu, mpdu, 1'b0);
    push_eof_padding(psdu, psdu_padded(rate, psdu.size()));
    progress($sformatf("round %0d: data MPDU, then a delimiter and receive end at octet %0d (%s)",
                       round, cut_at, round < 2 ? "a buffer free" : "no buffer free"));
    count_send(rate, psdu, round < 2, int'(cut_at), RXEND_CARRIER_LOST);
  end

  // A zero-length delimiter, a delimiter, and the receive end
  psdu.delete();
  begin
    logic [31:0] word;
    word = delimiter(0, 1'b0);
    for (int i = 0; i < 4; i++) psdu.push_back(word[8*i+:8]);
  end
  mpdu = qos_data_frame(u_phy.mac_addr, u_phy.peer_addr, 12'd110, RX_TID, 200, 8'(9));
  push_subframe(psdu, mpdu, 1'b0);
  push_eof_padding(psdu, psdu_padded(rate, psdu.size()));
  progress("a PPDU cut after its first delimiter, no buffer free");
  count_send(rate, psdu, 1'b0, 8, RXEND_CARRIER_LOST);
  repeat (20000) @(posedge clk);
  dump_region("rx_cpl.txt", RX_CPL_BASE, 16 * 16);
  regs_dump_counters("counters.txt");
endtask
