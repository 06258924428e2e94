// Host DMA and staging tests

localparam logic [15:0] HOST_REG_ECC_SCRUB = 16'h0150;
localparam logic [15:0] HOST_REG_ECC_INJECT = 16'h0154;
localparam logic [15:0] HOST_REG_TSF_LO = 16'h0200;
localparam logic [15:0] HOST_REG_TSF_HI = 16'h0204;
localparam logic [15:0] HOST_REG_ECC_LOG = 16'h0418;
localparam logic [15:0] HOST_REG_ECC_LOG_SYNDROME = 16'h041C;
localparam logic [15:0] HOST_REG_ECC_COUNTS = 16'h0540;
localparam logic [15:0] HOST_REG_ECC_LOST = 16'h0544;
localparam logic [3:0] HOST_PLAIN_TID = 4'd2;
localparam int unsigned HOST_RING_EXP = 5;
localparam logic [15:0] HOST_REG_IRQ_RAW = 16'h0408;
localparam logic [15:0] HOST_REG_IRQ_ERR_RING = 16'h040C;
localparam logic [15:0] HOST_REG_CNT_DMA_ERR = 16'h0554;
localparam logic [31:0] HOST_IRQ_DESC_ERR = 32'h4;

// One MPDU sent by the peer and what its completion must carry
typedef struct {
  octets_t     mpdu;
  bit          in_session;
  logic [11:0] sn;
  logic [3:0]  tid;
  phy_rate_t   rate;
  logic [7:0]  rssi;
  longint      rxstart_cycle;
  rx_status_e  status;
} host_rx_expect_t;

host_rx_expect_t host_expect[$];
int unsigned     host_ring_slots[$];
longint          host_tsf_base_cycle;
logic     [31:0] host_tsf_base;
bit              host_header_hit;

// Receive set-up with a session on RX_TID and the scrub stopped
task automatic host_rx_setup();
  apply_reset($urandom_range(40, 8));
  reg_write(HOST_REG_ECC_SCRUB, 32'd0);
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, vht_rate(7, 2, BW_40, 1'b1, 1'b1), MAX_MPDU_11454, 1'b0);
  rx_session_setup(0, 1, RX_TID, 12'd0, 16'd2000);
  rx_rings_setup(HOST_RING_EXP, 1 << HOST_RING_EXP);
endtask

// Load the TSF and note the cycle, so receive-start times can be predicted
task automatic host_load_tsf(input logic [31:0] value);
  reg_write(HOST_REG_TSF_LO, value);
  reg_write(HOST_REG_TSF_HI, 32'd0);
  host_tsf_base = value;
  host_tsf_base_cycle = cycle;
endtask

// Arm a two-bit error for the header word written at a later entry close
task automatic host_force_header_error(input int unsigned close_number = 1);
  logic rx_before;
  logic double_before;
  host_header_hit = 1'b0;
  for (int n = 0; n < close_number; n++) begin
    @(negedge clk);
    while (!u_dut.u_stage.u_rx.dag_stg_close_valid) @(negedge clk);
  end
  rx_before = u_dut.reg_stg_inject_rx;
  double_before = u_dut.reg_stg_inject_double;
  force u_dut.reg_stg_inject_valid = 1'b1;
  force u_dut.reg_stg_inject_rx = 1'b1;
  force u_dut.reg_stg_inject_double = 1'b1;

  // Hold the command low over the next edge, because these are flops of the
  // register block and keep a released value until they are next written.
  // Confirm meanwhile that the stimulus lands on the header write.
  for (int k = 0; k < 8; k++) begin
    @(negedge clk);
    if (u_dut.u_stage.u_rx.inject_armed_q && u_dut.u_stage.u_rx.slot_grant[1] &&
        !u_dut.u_stage.u_rx.dag_stg_wr_valid) begin
      host_header_hit = 1'b1;
    end
    if (k == 0) begin
      force u_dut.reg_stg_inject_valid = 1'b0;
      force u_dut.reg_stg_inject_rx = rx_before;
      force u_dut.reg_stg_inject_double = double_before;
    end else if (k == 1) begin
      release u_dut.reg_stg_inject_valid;
      release u_dut.reg_stg_inject_rx;
      release u_dut.reg_stg_inject_double;
    end
  end
  if (!host_header_hit) fail("the planted error missed the header word");
endtask

// Note the receive start of the next PPDU
task automatic host_watch_rxstart(output longint start);
  @(posedge clk);
  while (!phy_mac_rxstart) @(posedge clk);
  start = cycle;
endtask

// Send one MPDU outside the session, alone in a non-HT or VHT PPDU
task automatic host_send_plain(input phy_rate_t rate, input logic signed [7:0] rssi,
                               input logic [11:0] sn, input int unsigned body_len,
                               input bit header_error);
  host_rx_expect_t e;
  octets_t psdu;
  longint start;
  e.mpdu = qos_data_frame(u_phy.mac_addr, u_phy.peer_addr, sn, HOST_PLAIN_TID, body_len, 8'(sn));
  e.in_session = 1'b0;
  e.sn = sn;
  e.tid = HOST_PLAIN_TID;
  e.rate = rate;
  e.rssi = rssi;
  e.status = header_error ? RXS_ECC : RXS_OK;
  psdu.delete();
  if (rate.format == FMT_VHT) begin
    push_subframe(psdu, e.mpdu, 1'b1);
    push_eof_padding(psdu, psdu_padded(rate, psdu.size()));
  end else begin
    psdu = e.mpdu;
  end
  fork
    host_watch_rxstart(start);
    begin
      if (header_error) host_force_header_error();
    end
    begin
      u_phy.send_ppdu(rate, psdu, 1'b0, -1, RXEND_OK, rssi);
      repeat (SIFS_CYC + 2000) @(posedge clk);
    end
  join
  e.rxstart_cycle = start;
  host_expect.push_back(e);
endtask

// Send session MPDUs from sn0 in one A-MPDU, the last one with a bad header word if asked.
// The last MPDU is followed only by EOF padding, so its header write finds a free cycle.
task automatic host_send_session(input logic [11:0] sn0, input int unsigned count,
                                 input bit header_error);
  phy_rate_t rate;
  octets_t psdu;
  octets_t mpdus[$];
  longint start;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  build_rx_ampdu(rate, count, sn0, 100, 900, psdu, mpdus);
  fork
    begin
      if (header_error) host_force_header_error(count);
    end
    host_watch_rxstart(start);
    rx_exchange(rate, psdu, 1'b1);
  join
  foreach (mpdus[i]) begin
    host_rx_expect_t e;
    e.mpdu = mpdus[i];
    e.in_session = 1'b1;
    e.sn = 12'(sn0 + i);
    e.tid = RX_TID;
    e.rate = rate;
    e.rssi = 8'hD8;
    e.rxstart_cycle = start;
    e.status = (header_error && i == count - 1) ? RXS_ECC : RXS_OK;
    host_expect.push_back(e);
  end
endtask

// Match every completion to one expected MPDU, or to a buffer ring slot whose
// read failed, and check its fields and data
task automatic host_check_completions(input longint timeout);
  bit used[int];
  bit slot_used[int];
  int unsigned total;
  logic [31:0] hw_index;
  total = host_expect.size() + host_ring_slots.size();
  wait_completions(RX_CPL_BASE, total, timeout, "receive completions");
  for (int n = 0; n < total; n++) begin
    rx_cpl_t cpl;
    rx_cpl_t bare;
    int found;
    cpl = peek128(RX_CPL_BASE + 16 * n);
    found = -1;

    // Check a failed ring slot, which carries its slot number and nothing else
    if (cpl.status == RXS_RING_ERR) begin
      foreach (host_ring_slots[i]) begin
        if (host_ring_slots[i] == int'(cpl.buf_index) && !slot_used.exists(i)) found = i;
      end
      if (found < 0) begin
        fail($sformatf("completion %0d names ring slot %0d, which did not fail", n, cpl.buf_index));
        continue;
      end
      slot_used[found] = 1'b1;
      bare = '0;
      bare.status = RXS_RING_ERR;
      bare.buf_index = cpl.buf_index;
      bare.phase = cpl.phase;
      expect_equal($sformatf("fields of the completion of ring slot %0d", cpl.buf_index),
                   64'(cpl ^ bare), 64'd0);
      expect_equal($sformatf("upper fields of the completion of ring slot %0d", cpl.buf_index),
                   64'((cpl ^ bare) >> 64), 64'd0);
      progress($sformatf("completion %0d reports ring slot %0d", n, cpl.buf_index));
      continue;
    end
    foreach (host_ring_slots[i]) begin
      if (host_ring_slots[i] == int'(cpl.buf_index))
        fail($sformatf("completion %0d uses buffer %0d of a failed slot", n, cpl.buf_index));
    end
    foreach (host_expect[i]) begin
      if (host_expect[i].in_session == cpl.in_session && host_expect[i].sn == cpl.sn &&
          host_expect[i].tid == cpl.tid && !used.exists(i)) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("completion %0d for SN %0d TID %0d matches nothing sent", n, cpl.sn, cpl.tid));
      continue;
    end
    used[found] = 1'b1;
    begin
      host_rx_expect_t e;
      logic [AXI_ADDR_W-1:0] buf_addr;
      e = host_expect[found];
      expect_equal($sformatf("SN %0d status", e.sn), cpl.status, e.status);
      expect_equal($sformatf("SN %0d length", e.sn), cpl.length, e.mpdu.size() - 4);
      expect_equal($sformatf("SN %0d station", e.sn), cpl.station, 7'd1);
      // Rate, RSSI and TSF at the receive start, in and outside sessions
      begin
        longint elapsed_us;
        longint tsf_expected;
        elapsed_us = (e.rxstart_cycle - host_tsf_base_cycle) / CYC_PER_US;
        tsf_expected = longint'(host_tsf_base) + elapsed_us;
        expect_equal($sformatf("SN %0d rate", e.sn), cpl.rate, e.rate);
        expect_equal($sformatf("SN %0d RSSI", e.sn), {56'd0, cpl.rssi}, {56'd0, e.rssi});
        if (longint'(cpl.tsf_low) < tsf_expected - 1 || longint'(cpl.tsf_low) > tsf_expected + 1) begin
          fail($sformatf("SN %0d TSF %0d, receive start at %0d", e.sn, cpl.tsf_low, tsf_expected));
        end
      end
      if (cpl.status == RXS_OK) begin
        buf_addr = RX_BUF_BASE + AXI_ADDR_W'(cpl.buf_index) * RX_BUF_STRIDE;
        for (int k = 0; k < e.mpdu.size() - 4; k++) begin
          if (u_mem.peek_byte(buf_addr + k) != e.mpdu[k]) begin
            fail($sformatf("SN %0d octet %0d in buffer %0d", e.sn, k, cpl.buf_index));
            break;
          end
        end
      end
    end
  end

  // No completion beyond the MPDUs sent, and one slot taken for each
  repeat (20000) @(posedge clk);
  begin
    rx_cpl_t extra;
    extra = peek128(RX_CPL_BASE + 16 * total);
    if (extra.phase) fail("a completion beyond the MPDUs sent");
  end
  reg_read(ring_host_reg(REG_RING_RX_BUF) + 16'd4, hw_index);
  expect_equal("receive buffer ring slots taken", hw_index[15:0], 16'(total));
  dump_region("rx_cpl.txt", RX_CPL_BASE, 16 * total);
endtask

// Uncorrectable receive header words, and the rate, RSSI and TSF of each completion
task automatic test_host_rx_ecc();
  host_expect.delete();
  host_rx_setup();
  u_phy.peer_answers = 1'b0;
  host_load_tsf(32'h0012_3400);

  progress("single MPDUs outside the session");
  host_send_plain(nonht_rate(4'd4), -8'sd30, 12'd10, 300, 1'b0);
  host_send_plain(vht_rate(5, 1, BW_20, 1'b0, 1'b0), -8'sd55, 12'd11, 1200, 1'b0);
  host_send_plain(nonht_rate(4'd7), -8'sd71, 12'd12, 64, 1'b0);

  progress("uncorrectable header word on a single MPDU");
  host_send_plain(nonht_rate(4'd2), -8'sd44, 12'd13, 500, 1'b1);
  host_send_plain(vht_rate(3, 2, BW_40, 1'b1, 1'b0), -8'sd20, 12'd14, 900, 1'b0);
  host_send_plain(nonht_rate(4'd5), -8'sd62, 12'd15, 40, 1'b0);

  progress("uncorrectable header word on the last MPDU of an A-MPDU, then another A-MPDU");
  host_send_session(12'd0, 4, 1'b1);
  host_send_session(12'd4, 6, 1'b0);
  host_send_plain(nonht_rate(4'd6), -8'sd38, 12'd16, 700, 1'b0);

  host_check_completions(400000);
  progress($sformatf("%0d completions checked", host_expect.size()));
endtask

// A single session MPDU in a VHT PPDU, then an A-MPDU of the same session
task automatic test_host_rx_single_session();
  host_expect.delete();
  host_rx_setup();
  u_phy.peer_answers = 1'b0;
  host_load_tsf(32'd0);
  progress("single VHT MPDU of the session");
  host_send_session(12'd0, 1, 1'b0);
  progress("A-MPDU of the session behind it");
  host_send_session(12'd1, 6, 1'b0);
  host_check_completions(400000);
endtask

// Read one log record and its syndrome
task automatic host_read_log(output logic [31:0] record, output logic [31:0] syndrome);
  reg_read(HOST_REG_ECC_LOG, record);
  reg_read(HOST_REG_ECC_LOG_SYNDROME, syndrome);
endtask

// Port reads and the scrub find planted single-bit errors, and the log overflows
task automatic test_host_scrub();
  logic [31:0] record;
  logic [31:0] syndrome;
  logic [31:0] counts;
  logic [31:0] lost;
  int unsigned port_words[$];
  int unsigned scrub_words[$];
  longint pass_cycles;
  longint start;
  host_expect.delete();
  host_rx_setup();
  u_phy.peer_answers = 1'b0;
  host_load_tsf(32'd0);

  // Six planted errors read by the drain, one more than the log holds for one buffer
  progress("six single-bit errors read by the drain with the log unread");
  for (int i = 0; i < 6; i++) begin
    reg_write(HOST_REG_ECC_INJECT, 32'h1);
    host_send_plain(nonht_rate(4'd4), -8'sd40, 12'(100 + i), 200 + 40 * i, 1'b0);
  end
  host_check_completions(200000);
  reg_read(HOST_REG_ECC_COUNTS, counts);
  reg_read(HOST_REG_ECC_LOST, lost);
  expect_equal("corrected count after the port reads", counts[15:0], 16'd6);
  expect_equal("uncorrectable count after the port reads", counts[31:16], 16'd0);
  expect_equal("records lost to the full log", lost[15:0], 16'd1);

  // Five records wait, oldest first, then the log is empty
  for (int i = 0; i < 6; i++) begin
    host_read_log(record, syndrome);
    if (i < 5) begin
      expect_equal($sformatf("record %0d valid", i), record[31], 1'b1);
      expect_equal($sformatf("record %0d receive buffer", i), record[16], 1'b1);
      expect_equal($sformatf("record %0d found by a port read", i), record[17], 1'b0);
      expect_equal($sformatf("record %0d correctable", i), record[18], 1'b0);
      expect_equal($sformatf("record %0d high syndrome", i), syndrome[13:7], 7'd0);
      if (syndrome[6:0] == 7'd0) fail($sformatf("record %0d has no syndrome", i));
      if (i > 0 && int'(record[13:0]) <= port_words[$])
        fail($sformatf("record %0d at word %0d out of order", i, record[13:0]));
      port_words.push_back(int'(record[13:0]));
    end else begin
      expect_equal("empty log read", record, 32'd0);
      expect_equal("empty log syndrome", syndrome, 32'd0);
    end
  end
  progress($sformatf("log held %0d records and lost one", port_words.size()));

  // The scrub finds each word again and writes it back corrected
  progress("scrub at full rate over the receive buffer");
  reg_write(HOST_REG_ECC_SCRUB, 32'd1);
  pass_cycles = (SMALL_BUILD ? 4096 : 16384) * 2 + 4000;
  // Poll the log without pause, since the six words lie close together
  start = cycle;
  while (cycle - start < pass_cycles) begin
    host_read_log(record, syndrome);
    if (record[31]) begin
      if (record[16] && record[17] && !record[18] && record[19]) begin
        scrub_words.push_back(int'(record[13:0]));
      end else begin
        fail($sformatf("unexpected scrub record %h", record));
      end
    end
  end
  expect_equal("words corrected by the scrub", scrub_words.size(), 6);
  foreach (port_words[i]) begin
    bit seen;
    seen = 1'b0;
    foreach (scrub_words[j]) seen |= (scrub_words[j] == port_words[i]);
    if (!seen) fail($sformatf("word %0d was not found by the scrub", port_words[i]));
  end

  // A second pass finds nothing, so the words were written back
  repeat (pass_cycles) @(posedge clk);
  host_read_log(record, syndrome);
  expect_equal("log after a second scrub pass", record, 32'd0);
  reg_write(HOST_REG_ECC_SCRUB, 32'd0);
  reg_read(HOST_REG_ECC_COUNTS, counts);
  reg_read(HOST_REG_ECC_LOST, lost);
  expect_equal("corrected count after the scrub", counts[15:0], 16'd12);
  expect_equal("records lost after the scrub", lost[15:0], 16'd1);
  progress($sformatf("scrub corrected %0d words in place", scrub_words.size()));

  // Fill the log again from port reads, then let the scrub find the words with no room left
  progress("six more single-bit errors read by the drain, the log left full");
  for (int i = 0; i < 6; i++) begin
    reg_write(HOST_REG_ECC_INJECT, 32'h1);
    host_send_plain(nonht_rate(4'd4), -8'sd40, 12'(110 + i), 220 + 40 * i, 1'b0);
  end
  host_check_completions(200000);
  reg_read(HOST_REG_ECC_LOST, lost);
  expect_equal("records lost to the full log, second time", lost[15:0], 16'd2);
  progress("scrub at full rate with the log full");
  reg_write(HOST_REG_ECC_SCRUB, 32'd1);
  repeat (pass_cycles) @(posedge clk);
  reg_read(HOST_REG_ECC_COUNTS, counts);
  reg_read(HOST_REG_ECC_LOST, lost);
  expect_equal("corrected count after a scrub with the log full", counts[15:0], 16'd24);
  expect_equal("records lost after a scrub with the log full", lost[15:0], 16'd8);

  // A second pass finds nothing, because the scrub wrote back words whose records were lost
  repeat (pass_cycles) @(posedge clk);
  reg_write(HOST_REG_ECC_SCRUB, 32'd0);
  reg_read(HOST_REG_ECC_COUNTS, counts);
  reg_read(HOST_REG_ECC_LOST, lost);
  expect_equal("corrected count after a second pass", counts[15:0], 16'd24);
  expect_equal("records lost after a second pass", lost[15:0], 16'd8);

  // The log still holds the five port-read records, oldest first
  port_words.delete();
  for (int i = 0; i < 6; i++) begin
    host_read_log(record, syndrome);
    if (i < 5) begin
      expect_equal($sformatf("kept record %0d valid", i), record[31], 1'b1);
      expect_equal($sformatf("kept record %0d found by a port read", i), record[17], 1'b0);
      if (i > 0 && int'(record[13:0]) <= port_words[$])
        fail($sformatf("kept record %0d at word %0d out of order", i, record[13:0]));
      port_words.push_back(int'(record[13:0]));
    end else begin
      expect_equal("log after the kept records", record, 32'd0);
    end
  end
  progress("the full log kept its oldest records and counted the scrub's as lost");
endtask

// Queue MSDUs on transmit session ring 4 and ring its doorbell
task automatic host_tx_start(input int unsigned count, input logic [11:0] ssn);
  tx_session_setup(0, 1, TX_TID, ssn);
  ring_setup(4, TX_RING_BASE, 8);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 8);
  u_phy.peer_open_session(TX_TID, ssn);
  for (int i = 0; i < count; i++) begin
    tx_desc_t desc;
    desc = make_desc(1, TX_TID, TX_BUF_BASE + AXI_ADDR_W'(i) * 'h1000, 300 + 17 * i,
                     32'hC0DE_0000 + i, 1'b0);
    write_desc(TX_RING_BASE, 8, i, desc);
  end
  reg_write(ring_host_reg(4), 32'(count));
endtask

// A receive data write error, then a receive completion write error that halts its ring
task automatic test_host_write_err();
  logic [127:0] entry;
  logic [31:0] raw;
  dma_ring_rd_t state;
  rx_cpl_t cpl;
  host_expect.delete();
  host_rx_setup();
  u_phy.peer_answers = 1'b0;
  host_load_tsf(32'd5000);

  // The third MPDU lands in buffer 2, whose writes answer SLVERR
  progress("receive data write answered SLVERR");
  u_mem.set_error_range(RX_BUF_BASE + 2 * RX_BUF_STRIDE, RX_BUF_BASE + 3 * RX_BUF_STRIDE - 1,
                        AXI_RESP_SLVERR);
  for (int i = 0; i < 4; i++) host_send_plain(nonht_rate(4'd4), -8'sd40, 12'(200 + i), 400, 1'b0);
  host_expect[2].status = RXS_WRITE_ERR;
  host_check_completions(200000);

  // The next completion slot answers DECERR, so the receive completion ring halts
  progress("receive completion write answered DECERR");
  u_mem.set_error_range(RX_CPL_BASE + 16 * 4, RX_CPL_BASE + 16 * 4 + 15, AXI_RESP_DECERR);
  host_send_plain(nonht_rate(4'd4), -8'sd40, 12'd204, 400, 1'b0);
  repeat (20000) @(posedge clk);
  table_read(TBL_RING, TABLE_RING_RX_CPL, entry);
  state = dma_ring_rd_t'(entry);
  expect_equal("receive completion ring halted", state.halted, 1'b1);
  reg_read(16'h0408, raw);
  expect_equal("CPL_WR_ERR raised", raw[3], 1'b1);

  // Receive waits behind the halted ring while transmit completes
  host_send_plain(nonht_rate(4'd4), -8'sd40, 12'd205, 400, 1'b0);
  u_phy.peer_answers = 1'b1;
  progress("transmit session runs while the receive completion ring is halted");
  host_tx_start(6, 12'd0);
  wait_completions(TX_CPL_BASE, 6, 400000, "transmit completions");
  for (int i = 0; i < 6; i++) begin
    tx_cpl_t tx_cpl;
    tx_cpl = peek128(TX_CPL_BASE + 16 * i);
    expect_equal($sformatf("transmit completion %0d status", i), tx_cpl.status, TXS_OK);
  end
  cpl = peek128(RX_CPL_BASE + 16 * 5);
  expect_equal("no receive completion while halted", cpl.phase, 1'b0);

  // Restart with a cleared ring, and the failed completion is written first, at slot 0
  progress("restart the receive completion ring");
  u_mem.set_error_range('1, '0, AXI_RESP_SLVERR);
  for (int i = 0; i < (1 << HOST_RING_EXP); i++) begin
    for (int k = 0; k < 16; k += 4) u_mem.poke_word32(RX_CPL_BASE + 16 * i + k, 32'd0);
  end
  ring_setup(TABLE_RING_RX_CPL, RX_CPL_BASE, HOST_RING_EXP);
  wait_completions(RX_CPL_BASE, 2, 100000, "completions after the restart");
  for (int i = 0; i < 2; i++) begin
    cpl = peek128(RX_CPL_BASE + 16 * i);
    expect_equal($sformatf("SN of completion %0d after the restart", i), cpl.sn, 12'(204 + i));
    expect_equal($sformatf("status of completion %0d after the restart", i), cpl.status, RXS_OK);
  end
  repeat (2000) @(posedge clk);
  cpl = peek128(RX_CPL_BASE + 16 * 2);
  expect_equal("no third completion after the restart", cpl.phase, 1'b0);
  table_read(TBL_RING, TABLE_RING_RX_CPL, entry);
  state = dma_ring_rd_t'(entry);
  expect_equal("receive completion ring running again", state.halted, 1'b0);
endtask

// An uncorrectable transmit staging word forces a bad FCS, and the MPDU is retried
task automatic test_host_tx_ecc();
  phy_rate_t rate;
  logic [31:0] record;
  logic [31:0] syndrome;
  logic [31:0] counts;
  int unsigned retried;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  tx_setup(6, 200, 1200, 12'd0, rate);
  reg_write(HOST_REG_ECC_SCRUB, 32'd0);
  progress("two-bit error planted in the first transmit staging write");
  reg_write(HOST_REG_ECC_INJECT, 32'h2);
  reg_write(ring_host_reg(4), 32'd6);
  wait_completions(TX_CPL_BASE, 6, 1000000, "transmit completions");
  retried = 0;
  for (int i = 0; i < 6; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    expect_equal($sformatf("completion %0d status", i), cpl.status, TXS_OK);
    if (cpl.retries != 0) retried++;
  end
  expect_equal("MPDUs retried", retried, 1);
  expect_equal("MPDUs with a bad FCS at the peer", u_phy.peer_mpdus_bad, 1);
  if (u_phy.peer_mpdus_good < 6) fail($sformatf("%0d good MPDUs at the peer", u_phy.peer_mpdus_good));

  // One transmit record, uncorrectable, found by the framer's read
  host_read_log(record, syndrome);
  expect_equal("record valid", record[31], 1'b1);
  expect_equal("record from the transmit buffer", record[16], 1'b0);
  expect_equal("record from a port read", record[17], 1'b0);
  expect_equal("record uncorrectable", record[18], 1'b1);
  host_read_log(record, syndrome);
  expect_equal("log empty after one record", record[31], 1'b0);
  reg_read(HOST_REG_ECC_COUNTS, counts);
  expect_equal("uncorrectable count", counts[31:16], 16'd1);
  progress($sformatf("%0d PSDUs sent, %0d good and %0d bad MPDUs at the peer", u_phy.psdus_sent,
                     u_phy.peer_mpdus_good, u_phy.peer_mpdus_bad));
  dump_region("tx_cpl.txt", TX_CPL_BASE, 6 * 16);
endtask

// Receive buffer ring entries whose reads fail are completed in their place
task automatic test_host_ring_err();
  logic [31:0] value;
  host_expect.delete();
  host_ring_slots = '{1, 6};
  u_mem.add_read_error(RX_BUF_RING_BASE + 16 * 1, RX_BUF_RING_BASE + 16 * 1 + 15, AXI_RESP_SLVERR);
  u_mem.add_read_error(RX_BUF_RING_BASE + 16 * 6, RX_BUF_RING_BASE + 16 * 6 + 15, AXI_RESP_DECERR);
  host_rx_setup();
  u_phy.peer_answers = 1'b0;
  host_load_tsf(32'd0);

  // Traffic over both failed slots, single MPDUs first and then the session
  progress("ring slots 1 and 6 read with SLVERR and DECERR, five single MPDUs");
  for (int i = 0; i < 3; i++) begin
    host_send_plain(nonht_rate(4'd4), -8'sd42, 12'(40 + i), 120 + 60 * i, 1'b0);
  end
  for (int i = 0; i < 2; i++) begin
    host_send_plain(vht_rate(7, 2, BW_40, 1'b1, 1'b1), -8'sd44, 12'(50 + i), 300, 1'b0);
  end
  progress("A-MPDU of six session MPDUs");
  host_send_session(12'd0, 6, 1'b0);
  host_check_completions(400000);
  u_mem.clear_read_errors();

  // Interrupt, error ring and error count
  reg_read(HOST_REG_IRQ_RAW, value);
  expect_equal("DESC_ERR in IRQ_RAW", value & HOST_IRQ_DESC_ERR, HOST_IRQ_DESC_ERR);
  reg_read(HOST_REG_IRQ_ERR_RING, value);
  expect_equal("IRQ_ERR_RING", value, {1'b1, 22'd0, 9'(REG_RING_RX_BUF)});
  reg_read(HOST_REG_CNT_DMA_ERR, value);
  expect_equal("CNT_DMA_ERR", value, 32'd2);
  host_ring_slots.delete();
endtask

// Four transmit queues: two session rings and two category rings of one peer
localparam int unsigned HOST_QUEUES = 4;
localparam int unsigned HOST_QUEUE_EXP = 5;
localparam int unsigned HOST_BATCH = 8;
localparam int unsigned HOST_DESC_ERR_SLOT = 10;
localparam int unsigned HOST_DATA_ERR_SLOT = 13;
localparam longint HOST_RATE_SLACK_CYC = 40000;

function automatic int unsigned host_queue_ring(input int unsigned queue);
  case (queue)
    0: return 4;
    1: return 5;
    2: return AC_BE;
    default: return AC_VI;
  endcase
endfunction

function automatic logic [3:0] host_queue_tid(input int unsigned queue);
  case (queue)
    0: return 4'd0;
    1: return 4'd5;
    2: return 4'd3;
    default: return 4'd4;
  endcase
endfunction

function automatic logic [AXI_ADDR_W-1:0] host_queue_base(input int unsigned queue);
  return TX_RING_BASE + AXI_ADDR_W'(queue) * 'h1000;
endfunction

function automatic logic [31:0] host_queue_cookie(input int unsigned queue, input int unsigned slot);
  return 32'hB000_0000 + (32'(queue) << 16) + 32'(slot);
endfunction

function automatic logic [AXI_ADDR_W-1:0] host_queue_buffer(input int unsigned queue,
                                                            input int unsigned slot);
  return TX_BUF_BASE + AXI_ADDR_W'(queue * 64 + slot) * 'h800;
endfunction

// Write one batch on every queue and ring the doorbells together
task automatic host_queue_batch(input int unsigned first);
  for (int q = 0; q < HOST_QUEUES; q++) begin
    for (int i = first; i < first + HOST_BATCH; i++) begin
      write_desc(host_queue_base(q), HOST_QUEUE_EXP, i, make_desc(
                 1, host_queue_tid(q), host_queue_buffer(q, i), 200 + 40 * (i % HOST_BATCH),
                 host_queue_cookie(q, i), 1'b0));
    end
  end
  for (int q = 0; q < HOST_QUEUES; q++) begin
    reg_write(ring_host_reg(host_queue_ring(q)), 32'(first + HOST_BATCH));
  end
endtask

// Wait for the completions of a batch and measure each queue's time to its last one
task automatic host_queue_wait(input int unsigned done_before, input longint start,
                               output longint span[HOST_QUEUES], output int unsigned done);
  longint deadline;
  deadline = cycle + 1500000;
  done = done_before;
  while (done < done_before + HOST_QUEUES * HOST_BATCH && cycle < deadline) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * done);
    if (cpl.phase) done++;
    else repeat (64) @(posedge clk);
  end
  repeat (2000) @(posedge clk);
  for (int q = 0; q < HOST_QUEUES; q++) span[q] = 0;
  for (int n = done_before; n < done; n++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * n);
    for (int q = 0; q < HOST_QUEUES; q++) begin
      if (int'(cpl.ring) == host_queue_ring(q) && n < regs_tx_cpl_cycles.size())
        span[q] = regs_tx_cpl_cycles[n] - start;
    end
  end
endtask

// Read errors on one session ring while three other queues send at their own rate
task automatic test_host_read_err();
  phy_rate_t rate;
  longint start;
  longint span_clean[HOST_QUEUES];
  longint span_error[HOST_QUEUES];
  int unsigned done_clean;
  int unsigned done;
  bit seen[int];
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 6000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_RETRY_LIMIT, 32'h0000_0303);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  tx_session_setup(0, 1, host_queue_tid(0), 12'd0);
  tx_session_setup(1, 1, host_queue_tid(1), 12'd0);
  for (int q = 0; q < HOST_QUEUES; q++) begin
    ring_setup(host_queue_ring(q), host_queue_base(q), HOST_QUEUE_EXP);
  end
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 7);
  u_phy.peer_answers = 1'b1;
  u_phy.peer_open_session(host_queue_tid(0), 12'd0);
  u_phy.peer_open_session(host_queue_tid(1), 12'd0);
  fork
    regs_monitor();
  join_none
  wait (regs_monitor_on);

  // Reference batch without errors
  progress("batch 1: eight MSDUs on each of four queues, no errors");
  start = cycle;
  host_queue_batch(0);
  host_queue_wait(0, start, span_clean, done_clean);
  expect_equal("completions of the clean batch", done_clean, HOST_QUEUES * HOST_BATCH);
  for (int q = 0; q < HOST_QUEUES; q++) begin
    progress($sformatf("ring %0d done %0d cycles after its doorbell", host_queue_ring(q),
                       span_clean[q]));
  end

  // Second batch with a descriptor and a buffer of ring 4 read with SLVERR
  progress($sformatf("batch 2: ring 4 descriptor %0d and buffer %0d read with SLVERR",
                     HOST_DESC_ERR_SLOT, HOST_DATA_ERR_SLOT));
  u_mem.add_read_error(host_queue_base(0) + 32 * HOST_DESC_ERR_SLOT,
                       host_queue_base(0) + 32 * HOST_DESC_ERR_SLOT + 31, AXI_RESP_SLVERR);
  u_mem.add_read_error(host_queue_buffer(0, HOST_DATA_ERR_SLOT),
                       host_queue_buffer(0, HOST_DATA_ERR_SLOT) + 'h7FF, AXI_RESP_SLVERR);
  start = cycle;
  host_queue_batch(HOST_BATCH);
  host_queue_wait(done_clean, start, span_error, done);
  u_mem.clear_read_errors();
  dump_region("tx_cpl.txt", TX_CPL_BASE, 16 * done);
  expect_equal("completions of the batch with errors", done, 2 * HOST_QUEUES * HOST_BATCH);

  // Every completion of the second batch, by ring and slot
  for (int n = done_clean; n < done; n++) begin
    tx_cpl_t cpl;
    int queue;
    int slot;
    cpl = peek128(TX_CPL_BASE + 16 * n);
    queue = -1;
    for (int q = 0; q < HOST_QUEUES; q++) if (int'(cpl.ring) == host_queue_ring(q)) queue = q;
    slot = (cpl.cookie == 32'd0) ? int'(HOST_DESC_ERR_SLOT) : int'(cpl.cookie[15:0]);
    if (queue < 0) begin
      fail($sformatf("completion %0d names ring %0d", n, cpl.ring));
      continue;
    end
    if (seen.exists(queue * 64 + slot)) fail($sformatf("ring %0d slot %0d completed twice",
                                                       cpl.ring, slot));
    seen[queue*64+slot] = 1'b1;
    if (queue == 0 && slot == HOST_DESC_ERR_SLOT) begin
      expect_equal("status of the descriptor read with SLVERR", cpl.status, TXS_FETCH_ERROR);
      expect_equal("descriptors of the failed descriptor", cpl.msdus, 16'd1);
    end else if (queue == 0 && slot == HOST_DATA_ERR_SLOT) begin
      // It never went on air, so its retries field is zero, and its reads show the retries
      expect_equal("status of the buffer read with SLVERR", cpl.status, TXS_FETCH_ERROR);
      expect_equal("retries of the MPDU never on air", cpl.retries, 4'd0);
      if (u_mem.error_bursts_at(host_queue_buffer(0, HOST_DATA_ERR_SLOT)) < 2) begin
        fail($sformatf("the MPDU whose buffer read failed was read %0d times, not retried",
                       u_mem.error_bursts_at(host_queue_buffer(0, HOST_DATA_ERR_SLOT))));
      end
    end else begin
      expect_equal($sformatf("ring %0d slot %0d status", cpl.ring, slot), cpl.status, TXS_OK);
      expect_equal($sformatf("ring %0d slot %0d cookie", cpl.ring, slot), cpl.cookie,
                   host_queue_cookie(queue, slot));
    end
  end

  // The other queues keep their own rate
  for (int q = 0; q < HOST_QUEUES; q++) begin
    progress($sformatf("ring %0d done %0d cycles after its doorbell, %0d without errors",
                       host_queue_ring(q), span_error[q], span_clean[q]));
    if (q != 0 && span_error[q] > 2 * span_clean[q] + HOST_RATE_SLACK_CYC) begin
      fail($sformatf("ring %0d slowed from %0d to %0d cycles", host_queue_ring(q), span_clean[q],
                     span_error[q]));
    end
  end
  for (int q = 0; q < HOST_QUEUES; q++) begin
    logic [31:0] hw_index;
    reg_read(ring_host_reg(host_queue_ring(q)) + 16'd4, hw_index);
    expect_equal($sformatf("ring %0d consumer index", host_queue_ring(q)), hw_index[15:0],
                 16'(2 * HOST_BATCH));
  end
endtask
