// Session exchanges at a non-HT rate

localparam int unsigned NONHT_ACK_STATION = 0;
localparam logic [3:0] NONHT_ACK_TID = 4'd6;
localparam int unsigned NONHT_ACK_AC = AC_VO;
localparam int unsigned NONHT_ACK_RING = 4;
localparam int unsigned NONHT_ACK_RING_EXP = 4;
localparam int unsigned NONHT_ACK_MSDUS = 4;
localparam logic [3:0] NONHT_ACK_RATE = 4'd4;
localparam logic [7:0] NONHT_ACK_BASIC_RATES = 8'h15;
localparam int unsigned NONHT_ACK_QOS_HEADER = 26;
localparam logic [15:0] NONHT_ACK_REG_CNT_RETRY = 16'h0514;
localparam logic [15:0] NONHT_ACK_REG_CNT_DROP = 16'h0518;
localparam logic [15:0] NONHT_ACK_REG_RESP_TIMEOUT = 16'h0630;
localparam logic [15:0] NONHT_ACK_REG_FOREIGN = 16'h0640;
localparam logic [15:0] NONHT_ACK_REG_STA_TX_MPDUS = 16'h2000 + 16'(32 * NONHT_ACK_STATION);
localparam logic [15:0] NONHT_ACK_REG_STA_BA_MISSED = NONHT_ACK_REG_STA_TX_MPDUS + 16'h0010;

// PSDUs of the running part, taken at their transmit end
bit nonht_ack_watch = 1'b0;
string nonht_ack_name = "";
int unsigned nonht_ack_seen = 0;
int unsigned nonht_ack_data = 0;
int unsigned nonht_ack_bars = 0;
int unsigned nonht_ack_sent[int unsigned];
int unsigned nonht_ack_lengths[NONHT_ACK_MSDUS];
logic [15:0] nonht_ack_duration;

// Duration of a data MPDU answered by an ACK at the highest basic rate up to 24 Mb/s
function automatic logic [15:0] nonht_ack_expected_duration(input logic [7:0] basic_rates);
  logic [3:0] index;
  longint unsigned cycles;
  index = 4'd0;
  for (int r = 0; r <= 4; r++) if (basic_rates[r]) index = 4'(r);
  cycles = SIFS_CYC + ppdu_cycles(nonht_rate(index), 14);
  return 16'((cycles + CYC_PER_US - 1) / CYC_PER_US);
endfunction

// Check one PSDU against the rules for a non-HT session MPDU and its BlockAckReq
function automatic void nonht_ack_take_psdu(input string part);
  txvector_t vector;
  int unsigned size;
  logic [7:0] kind;
  vector = u_phy.tx_vector;
  size = u_phy.tx_psdu.size();
  if (vector.rate.format != FMT_NON_HT) begin
    fail($sformatf("%s: PSDU %0d sent at rate %h, not in a non-HT PPDU", part, u_phy.psdus_sent - 1,
                   vector.rate));
    return;
  end
  if (size < 24 || !fcs_good(u_phy.tx_psdu, 0, size)) begin
    fail($sformatf("%s: PSDU %0d of %0d octets is not one MPDU with a good FCS", part,
                   u_phy.psdus_sent - 1, size));
    return;
  end
  kind = u_phy.tx_psdu[0];
  if (kind == 8'h84) begin
    nonht_ack_bars++;
    progress($sformatf("%s: BlockAckReq TID %0d SSN %0d", part, u_phy.tx_psdu[17][7:4],
                       get16(u_phy.tx_psdu, 18) >> 4));
    return;
  end
  if (kind != 8'h88) begin
    fail($sformatf("%s: PSDU %0d is frame type %h, neither QoS data nor BlockAckReq", part,
                   u_phy.psdus_sent - 1, kind));
    return;
  end

  // One QoS data MPDU to the peer with Normal Ack
  begin
    logic [11:0] sn;
    logic [7:0] qos;
    logic [15:0] duration;
    sn = get16(u_phy.tx_psdu, 22) >> 4;
    qos = u_phy.tx_psdu[24];
    duration = get16(u_phy.tx_psdu, 2);
    nonht_ack_data++;
    if (vector.rate.mcs != NONHT_ACK_RATE) begin
      fail($sformatf("%s: SN %0d sent at non-HT rate %0d, not the station's 24 Mb/s", part, sn,
                     vector.rate.mcs));
    end
    nonht_ack_sent[int'(sn)] = nonht_ack_sent.exists(int'(sn)) ? nonht_ack_sent[int'(sn)] + 1 : 1;
    progress($sformatf("%s: QoS data SN %0d, %0d octets, Duration %0d us, ack policy %0d", part,
                       sn, size, duration, qos[6:5]));
    expect_equal($sformatf("%s: address 1 of SN %0d", part, sn), get_addr(u_phy.tx_psdu, 4),
                 u_phy.peer_addr);
    expect_equal($sformatf("%s: address 2 of SN %0d", part, sn), get_addr(u_phy.tx_psdu, 10),
                 u_phy.mac_addr);
    expect_equal($sformatf("%s: TID of SN %0d", part, sn), qos[3:0], NONHT_ACK_TID);
    expect_equal($sformatf("%s: ack policy of SN %0d (Normal Ack)", part, sn), qos[6:5], 2'b00);
    expect_equal($sformatf("%s: Retry bit of SN %0d", part, sn), u_phy.tx_psdu[1][3], 1'b0);
    expect_equal($sformatf("%s: Duration of SN %0d (SIFS and an ACK)", part, sn), duration,
                 nonht_ack_duration);
    if (sn < NONHT_ACK_MSDUS) begin
      expect_equal($sformatf("%s: PSDU length of SN %0d (one MPDU)", part, sn), size,
                   NONHT_ACK_QOS_HEADER + nonht_ack_lengths[sn] + 4);
    end else begin
      fail($sformatf("%s: SN %0d outside the %0d MSDUs posted", part, sn, NONHT_ACK_MSDUS));
    end
  end
endfunction

always @(posedge clk) begin
  if (nonht_ack_watch && u_phy.psdus_sent != nonht_ack_seen) begin
    nonht_ack_seen = u_phy.psdus_sent;
    nonht_ack_take_psdu(nonht_ack_name);
  end
end

// Reset, station 0 at 24 Mb/s, session 0 with window 16, four MSDUs posted
task automatic nonht_ack_part(input string part, input logic [31:0] retry_limit,
                              input int lost_ack_sn, input int unsigned want_bars,
                              input int unsigned want_retry, input int unsigned want_timeouts);
  tx_sess_entry_t entry;
  logic [31:0] value;
  progress($sformatf("%s: RETRY_LIMIT %h, ACK of SN %0d lost", part, retry_limit, lost_ack_sn));
  apply_reset($urandom_range(40, 8));
  for (int i = 0; i < 4 * (1 << NONHT_ACK_RING_EXP); i++) u_mem.poke_word32(TX_CPL_BASE + 4 * i, 0);
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_RETRY_LIMIT, retry_limit);
  reg_read(REG_BASIC_RATES, value);
  nonht_ack_duration = nonht_ack_expected_duration(value[7:0]);
  station_setup(NONHT_ACK_STATION, u_phy.peer_addr, nonht_rate(NONHT_ACK_RATE), MAX_MPDU_3895,
                1'b0);
  entry = '0;
  entry.valid = 1'b1;
  entry.station = STA_W'(NONHT_ACK_STATION);
  entry.tid = NONHT_ACK_TID;
  entry.win_size = 7'd16;
  entry.ssn = 12'd0;
  table_write(TBL_TX_SESS, 0, 128'(entry));
  ring_setup(NONHT_ACK_RING, TX_RING_BASE, NONHT_ACK_RING_EXP);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, NONHT_ACK_RING_EXP);
  u_phy.peer_open_session(NONHT_ACK_TID, 12'd0);
  u_phy.lost_ack_keys.delete();
  if (lost_ack_sn >= 0) u_phy.lost_ack_keys.push_back(4096 * int'(NONHT_ACK_TID) + lost_ack_sn);

  // Post the MSDUs behind one producer index write
  for (int i = 0; i < NONHT_ACK_MSDUS; i++) begin
    write_desc(TX_RING_BASE, NONHT_ACK_RING_EXP, i,
               make_desc(NONHT_ACK_STATION, NONHT_ACK_TID, TX_BUF_BASE + AXI_ADDR_W'(i) * 'h1000,
                         nonht_ack_lengths[i], 32'h7A00_0000 + 32'(i), 1'b0));
  end
  nonht_ack_seen = u_phy.psdus_sent;
  nonht_ack_data = 0;
  nonht_ack_bars = 0;
  nonht_ack_sent.delete();
  nonht_ack_name = part;
  nonht_ack_watch = 1'b1;
  watchdog_cycles = cycle + 3000000;
  progress($sformatf("%s: %0d MSDUs of %0d, %0d, %0d and %0d octets, expected Duration %0d us",
                     part, NONHT_ACK_MSDUS, nonht_ack_lengths[0], nonht_ack_lengths[1],
                     nonht_ack_lengths[2], nonht_ack_lengths[3], nonht_ack_duration));
  reg_write(ring_host_reg(NONHT_ACK_RING), 32'(NONHT_ACK_MSDUS));
  wait_completions(TX_CPL_BASE, NONHT_ACK_MSDUS, 2000000, {part, " completions"}, 800000);

  // Leave room for a BlockAckReq or retry that should not come
  repeat (300 * CYC_PER_US) @(posedge clk);
  nonht_ack_watch = 1'b0;

  // Completions
  for (int i = 0; i < NONHT_ACK_MSDUS; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    if (!cpl.phase) continue;
    progress($sformatf("%s: completion %0d cookie %h SN %0d status %0d retries %0d", part, i,
                       cpl.cookie, cpl.sn, cpl.status, cpl.retries));
    expect_equal($sformatf("%s: SN of cookie %h", part, cpl.cookie), cpl.sn,
                 12'(cpl.cookie - 32'h7A00_0000));
    expect_equal($sformatf("%s: ring of completion %0d", part, i), cpl.ring, NONHT_ACK_RING);
    expect_equal($sformatf("%s: status of SN %0d", part, cpl.sn), cpl.status, TXS_OK);
    expect_equal($sformatf("%s: retries of SN %0d", part, cpl.sn), cpl.retries, 4'd0);
  end

  // PPDUs on air
  progress($sformatf("%s: %0d data PPDUs, %0d BlockAckReqs", part, nonht_ack_data,
                     nonht_ack_bars));
  for (int i = 0; i < NONHT_ACK_MSDUS; i++) begin
    expect_equal($sformatf("%s: transmissions of SN %0d", part, i),
                 nonht_ack_sent.exists(i) ? nonht_ack_sent[i] : 0, 1);
  end
  expect_equal($sformatf("%s: BlockAckReqs sent", part), nonht_ack_bars, want_bars);

  // Counters
  reg_read(NONHT_ACK_REG_CNT_RETRY, value);
  progress($sformatf("%s: CNT_RETRY %0d", part, value));
  expect_equal($sformatf("%s: CNT_RETRY", part), value, want_retry);
  reg_read(NONHT_ACK_REG_CNT_DROP, value);
  expect_equal($sformatf("%s: CNT_DROP", part), value, 0);
  for (int ac = 0; ac < 4; ac++) begin
    logic [31:0] timeouts;
    logic [31:0] foreign;
    reg_read(NONHT_ACK_REG_RESP_TIMEOUT + 16'(4 * ac), timeouts);
    reg_read(NONHT_ACK_REG_FOREIGN + 16'(4 * ac), foreign);
    if (timeouts != 0 || foreign != 0 || ac == NONHT_ACK_AC) begin
      progress($sformatf("%s: CNT_RESP_TIMEOUT(%0d) %0d, CNT_FOREIGN(%0d) %0d", part, ac,
                         timeouts, ac, foreign));
    end
    expect_equal($sformatf("%s: CNT_RESP_TIMEOUT(%0d)", part, ac), timeouts,
                 ac == NONHT_ACK_AC ? want_timeouts : 0);
    expect_equal($sformatf("%s: CNT_FOREIGN(%0d)", part, ac), foreign, 0);
  end
  reg_read(NONHT_ACK_REG_STA_TX_MPDUS, value);
  expect_equal($sformatf("%s: CNT_STA_TX_MPDUS(%0d)", part, NONHT_ACK_STATION), value,
               NONHT_ACK_MSDUS);
  reg_read(NONHT_ACK_REG_STA_BA_MISSED, value);
  progress($sformatf("%s: CNT_STA_BA_MISSED(%0d) %0d", part, NONHT_ACK_STATION, value));
  expect_equal($sformatf("%s: CNT_STA_BA_MISSED(%0d)", part, NONHT_ACK_STATION), value,
               want_timeouts);
  dump_region($sformatf("tx_cpl_%s.txt", part), TX_CPL_BASE, 16 * NONHT_ACK_MSDUS);
endtask

// Four session MSDUs at 24 Mb/s, each answered by an ACK: at the reset retry limit, at a long
// limit of 1, and with the ACK of SN 1 lost, which makes a BlockAckReq due
task automatic test_tx_nonht_session_ack();
  nonht_ack_lengths = '{60, 1500, 412, 987};
  nonht_ack_part("reset_limit", 32'h0000_0407, -1, 0, 0, 0);
  nonht_ack_part("long_limit_1", 32'h0000_0107, -1, 0, 0, 0);
  nonht_ack_part("lost_ack", 32'h0000_0407, 1, 1, 1, 1);
endtask
