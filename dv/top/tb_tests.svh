// Top-level tests

typedef struct {
  logic [15:0] addr;
  logic [31:0] value;
} reg_reset_t;

// Reset values of the register map
function automatic void reset_values(ref reg_reset_t table_q[$]);
  table_q = '{
      '{16'h0000, 32'h434C_4D41},
      '{16'h0004, 32'h0001_0000},
      '{16'h0008, BUILD_VALUE},
      '{16'h0100, 32'h0},
      '{16'h0104, 32'h0},
      '{16'h0108, 32'h0},
      '{16'h010C, 32'h0},
      '{16'h0110, 32'h0},
      '{16'h0114, 32'h15},
      '{16'h0118, 32'hFFFF},
      '{16'h011C, 32'h0407},
      '{16'h0120, 32'h40},
      '{16'h0124, 32'h2D},
      '{16'h0128, 32'h2D},
      '{16'h012C, 32'h3E8},
      '{16'h0130, 32'h5E},
      '{16'h0134, 32'h3000},
      '{16'h0138, 32'h800},
      '{16'h0140, 32'h0000_0A47},
      '{16'h0144, 32'h0000_0A43},
      '{16'h0148, 32'h0BC0_0432},
      '{16'h014C, 32'h05E0_0322},
      '{16'h0200, 32'h0},
      '{16'h0204, 32'h0},
      '{16'h0300, 32'h0},
      '{16'h0304, 32'h0},
      '{16'h0308, 32'h0},
      '{16'h030C, 32'h0},
      '{16'h0310, 32'h0},
      '{16'h0314, 32'h0},
      '{16'h0318, 32'h0},
      '{16'h031C, 32'h0},
      '{16'h0400, 32'h0},
      '{16'h0404, 32'h0},
      '{16'h0408, 32'h0},
      '{16'h040C, 32'h0},
      '{16'h0410, 32'h1},
      '{16'h0414, 32'h1},
      '{16'h0500, 32'h0},
      '{16'h0504, 32'h0},
      '{16'h0508, 32'h0},
      '{16'h050C, 32'h0},
      '{16'h0510, 32'h0},
      '{16'h0514, 32'h0},
      '{16'h0518, 32'h0}
  };
  foreach (table_q[i]) begin
    if (table_q[i].addr == 16'h0200) table_q[i].value = 32'h0;
  end
  for (int ring = 0; ring < 263; ring++) begin
    if (SMALL_BUILD && ring >= 20 && ring < 260) continue;
    table_q.push_back('{16'(16'h1000 + 8 * ring), 32'h0});
    table_q.push_back('{16'(16'h1004 + 8 * ring), 32'h0});
  end
endfunction

// Reset and register smoke test
task automatic test_reg_smoke();
  reg_reset_t table_q[$];
  logic [15:0] unmapped[$];
  logic [31:0] data;
  axi_resp_e resp;
  longint taken;

  unmapped = '{
      16'h000C,
      16'h00FC,
      16'h013C,
      16'h0158,
      16'h0208,
      16'h0320,
      16'h0420,
      16'h0530,
      16'h1838,
      16'hFFFC
  };

  apply_reset($urandom_range(40, 8));

  // Read in the first cycle after reset ends
  progress("read ID in the first cycle after reset");
  reg_read_resp(REG_ID, data, resp);
  taken = cycle - reset_release_cycle;
  expect_equal("ID after reset", data, 32'h434C_4D41);
  if (taken > SWEEP_MAX_CYC + 8)
    fail($sformatf("first access answered %0d cycles after reset", taken));
  progress($sformatf("first access answered after %0d cycles", taken));

  // Every reset value
  reset_values(table_q);
  progress($sformatf("check %0d reset values", table_q.size()));
  foreach (table_q[i]) begin
    reg_read_resp(table_q[i].addr, data, resp);
    if (resp != AXI_RESP_OKAY)
      fail($sformatf("read of %h answered %s", table_q[i].addr, resp.name()));
    if (table_q[i].addr != 16'h0200 && table_q[i].addr != 16'h0204) begin
      expect_equal($sformatf("reset value of %h", table_q[i].addr), data, table_q[i].value);
    end
  end

  // Unmapped addresses and bad strobes
  progress("unmapped addresses answer SLVERR");
  foreach (unmapped[i]) begin
    reg_read_resp(unmapped[i], data, resp);
    expect_equal($sformatf("read response of unmapped %h", unmapped[i]), resp, AXI_RESP_SLVERR);
    expect_equal($sformatf("read data of unmapped %h", unmapped[i]), data, 32'h0);
    reg_write_resp(unmapped[i], 32'hDEAD_BEEF, resp);
    expect_equal($sformatf("write response of unmapped %h", unmapped[i]), resp, AXI_RESP_SLVERR);
  end
  if (SMALL_BUILD) begin
    reg_read_resp(ring_host_reg(20), data, resp);
    expect_equal("session ring 16 of the small build", resp, AXI_RESP_SLVERR);
  end
  reg_write_resp(REG_MAX_MPDUS, 32'h10, resp, 4'b0011);
  expect_equal("partial strobe write response", resp, AXI_RESP_SLVERR);
  reg_read(REG_MAX_MPDUS, data);
  expect_equal("partial strobe write changes nothing", data, 32'h40);

  // Read-write, read-only and unused bits
  progress("write and read back");
  reg_write(REG_OWN_ADDR_LO, 32'h0000_1102);
  reg_write(REG_OWN_ADDR_HI, 32'hFFFF_0201);
  reg_read(REG_OWN_ADDR_HI, data);
  expect_equal("unused bits of OWN_ADDR_HI", data, 32'h0000_0201);
  reg_read(REG_OWN_ADDR_LO, data);
  expect_equal("OWN_ADDR_LO", data, 32'h0000_1102);
  reg_write_resp(REG_ID, 32'h0, resp);
  expect_equal("write to read-only ID", resp, AXI_RESP_OKAY);
  reg_read(REG_ID, data);
  expect_equal("ID after a write", data, 32'h434C_4D41);
  reg_write(REG_RTS_THRESHOLD, 32'hABCD_1234);
  reg_read(REG_RTS_THRESHOLD, data);
  expect_equal("RTS_THRESHOLD keeps bits 15:0", data, 32'h0000_1234);
  reg_write(REG_CNT_BAD_FCS, 32'h5);
  reg_read(REG_CNT_BAD_FCS, data);
  expect_equal("counter cleared by a write", data, 32'h0);

  // Table window refuses an index outside the build
  progress("table window");
  reg_write(REG_TBL_TABLE, 32'(TBL_STATION));
  reg_write(REG_TBL_INDEX, 32'(STATIONS));
  reg_write(REG_TBL_CMD, 32'h1);
  reg_read(REG_TBL_STATUS, data);
  expect_equal("station index past the build refused", data[2:0], 3'b100);
  station_setup(1, u_phy.peer_addr, vht_rate(7, 2, BW_40, 1'b1, 1'b1), MAX_MPDU_11454, 1'b0);
  begin
    logic [127:0] entry;
    sta_entry_t want;
    table_read(TBL_STATION, 1, entry);
    want = '0;
    want.valid = 1'b1;
    want.addr = u_phy.peer_addr;
    want.aid = 12'd2;
    want.max_mpdu = MAX_MPDU_11454;
    want.max_ampdu_exp = 3'd7;
    want.rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
    want.qos = 1'b1;
    expect_equal("station entry read back, low", entry[63:0], 64'(want));
    expect_equal("station entry read back, high", entry[127:64], 64'(128'(want) >> 64));
  end
  reg_read(REG_IRQ_STATUS, data);
  expect_equal("no interrupt after setup", data, 32'h0);
  if (mac_host_irq) fail("interrupt high with nothing enabled");
endtask

// Receive an A-MPDU and answer it with a block ack
localparam logic [3:0] RX_TID = 4'd6;

// Peer PSDU of the given SNs. Flag bits per MPDU: 1 bad FCS, 2 bad
// delimiter CRC, 4 a delimiter signature inside the payload.
localparam int unsigned FLAG_BAD_FCS = 1;
localparam int unsigned FLAG_BAD_DELIM = 2;
localparam int unsigned FLAG_FAKE_DELIM = 4;
localparam int unsigned FAKE_DELIM_OFFSET = 36;

// More decoys: 8 a QoS data header for another receiver behind the planted
// delimiter, 16 the signature in every 4-octet slot of the rest of the body
localparam int unsigned FLAG_FAKE_HEADER = 8;
localparam int unsigned FLAG_SIG_FILL = 16;
localparam logic [47:0] DECOY_RA = 48'h99_99_00_00_00_02;

function automatic void plant_decoys(ref octets_t mpdu, input int unsigned flags);
  int unsigned from;
  from = FAKE_DELIM_OFFSET + 4;
  if ((flags & FLAG_FAKE_HEADER) != 0) begin
    mpdu[from]   = 8'h88;
    mpdu[from+1] = 8'h00;
    mpdu[from+2] = 8'h00;
    mpdu[from+3] = 8'h00;
    for (int k = 0; k < 6; k++) mpdu[from+4+k] = DECOY_RA[8*k+:8];
    from += 12;
  end
  if ((flags & FLAG_SIG_FILL) != 0) begin
    for (int k = from; k + 4 < mpdu.size(); k++) if (k % 4 == 3) mpdu[k] = DELIM_SIGNATURE;
  end
endfunction

task automatic build_rx_psdu(input phy_rate_t rate, input int unsigned sns[$],
                             input int unsigned flags[$], input int unsigned min_len,
                             input int unsigned max_len, output octets_t psdu,
                             ref octets_t mpdus[$]);
  int fd;
  fd = $fopen({out_dir, "/rx_psdu.txt"}, "a");
  psdu.delete();
  mpdus.delete();
  foreach (sns[i]) begin
    octets_t mpdu;
    int unsigned body_len;
    int unsigned start;
    body_len = $urandom_range(max_len, min_len);
    mpdu =
        qos_data_frame(u_phy.mac_addr, u_phy.peer_addr, 12'(sns[i]), RX_TID, body_len, 8'(i * 13));

    // Plant a valid delimiter in the payload, then fix the FCS
    if ((flags[i] & FLAG_FAKE_DELIM) != 0) begin
      logic [31:0] fake;
      fake = delimiter(64, 1'b0);
      for (int k = 0; k < 4; k++) mpdu[FAKE_DELIM_OFFSET+k] = fake[8*k+:8];
    end
    if ((flags[i] & (FLAG_FAKE_HEADER | FLAG_SIG_FILL)) != 0) plant_decoys(mpdu, flags[i]);
    if ((flags[i] & (FLAG_FAKE_DELIM | FLAG_FAKE_HEADER | FLAG_SIG_FILL)) != 0) begin
      repeat (4) void'(mpdu.pop_back());
      append_fcs(mpdu);
    end
    mpdus.push_back(mpdu);
    if ((flags[i] & FLAG_BAD_FCS) != 0) mpdu[mpdu.size()-1] ^= 8'hFF;
    start = psdu.size();
    push_subframe(psdu, mpdu, sns.size() == 1);
    if ((flags[i] & FLAG_BAD_DELIM) != 0) psdu[start+2] ^= 8'hFF;
    $fwrite(fd, "MPDU %0d %0d %0d %0d %0d\n", i, sns[i] % 4096, body_len, (i * 13) % 256, flags[i]);
  end
  push_eof_padding(psdu, psdu_padded(rate, psdu.size()));
  $fwrite(fd, "PSDU %h %0d ", rate, psdu.size());
  foreach (psdu[i]) $fwrite(fd, "%02h", psdu[i]);
  $fwrite(fd, "\n");
  $fclose(fd);
endtask

task automatic build_rx_ampdu(input phy_rate_t rate, input int unsigned count,
                              input logic [11:0] sn0, input int unsigned min_len,
                              input int unsigned max_len, output octets_t psdu,
                              ref octets_t mpdus[$]);
  int unsigned sns  [$];
  int unsigned flags[$];
  for (int i = 0; i < count; i++) begin
    sns.push_back((sn0 + i) % 4096);
    flags.push_back(0);
  end
  build_rx_psdu(rate, sns, flags, min_len, max_len, psdu, mpdus);
endtask

// Log a pause in the peer's traffic for the reorder model
task automatic peer_pause(input longint cycles);
  int fd;
  fd = $fopen({out_dir, "/rx_psdu.txt"}, "a");
  $fwrite(fd, "WAIT %0d\n", cycles);
  $fclose(fd);
  repeat (cycles) @(posedge clk);
endtask

// Send a BlockAckReq from the peer
task automatic peer_bar(input logic [11:0] ssn);
  int fd;
  octets_t frame;
  frame = block_ack_req_frame(u_phy.mac_addr, u_phy.peer_addr, RX_TID, ssn);
  fd = $fopen({out_dir, "/rx_psdu.txt"}, "a");
  $fwrite(fd, "BAR %0d\n", ssn);
  $fclose(fd);
  u_phy.send_ppdu(nonht_rate(4'd4), frame);
endtask

task automatic rx_setup(input int unsigned buffers, input int unsigned size_exp,
                        input logic [11:0] ssn);
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, vht_rate(7, 2, BW_40, 1'b1, 1'b1), MAX_MPDU_11454, 1'b0);
  rx_session_setup(0, 1, RX_TID, ssn, 16'd2000);
  rx_rings_setup(size_exp, buffers);
endtask

// Compare the host buffers and completions with the MPDUs sent
task automatic check_rx_delivery(input octets_t mpdus[$], input logic [11:0] sn0);
  for (int i = 0; i < mpdus.size(); i++) begin
    rx_cpl_t cpl;
    logic [AXI_ADDR_W-1:0] buf_addr;
    cpl = peek128(RX_CPL_BASE + 16 * i);
    expect_equal($sformatf("completion %0d SN", i), cpl.sn, 12'(sn0 + i));
    expect_equal($sformatf("completion %0d status", i), cpl.status, RXS_OK);
    expect_equal($sformatf("completion %0d in session", i), cpl.in_session, 1'b1);
    expect_equal($sformatf("completion %0d TID", i), cpl.tid, RX_TID);
    expect_equal($sformatf("completion %0d station", i), cpl.station, 7'd1);
    expect_equal($sformatf("completion %0d length", i), cpl.length, mpdus[i].size() - 4);
    buf_addr = RX_BUF_BASE + AXI_ADDR_W'(cpl.buf_index) * RX_BUF_STRIDE;
    for (int k = 0; k < mpdus[i].size() - 4; k++) begin
      if (u_mem.peek_byte(buf_addr + k) != mpdus[i][k]) begin
        fail($sformatf(
             "MPDU %0d octet %0d in buffer %0d: got %h, want %h",
             i,
             k,
             cpl.buf_index,
             u_mem.peek_byte(
                 buf_addr + k
             ),
             mpdus[i][k]
             ));
        break;
      end
    end
  end
endtask

task automatic test_rx_ampdu();
  octets_t psdu;
  octets_t mpdus[$];
  phy_rate_t rate;
  logic [11:0] sn0;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  sn0  = 12'd4090;
  rx_setup(32, 5, sn0);
  u_phy.peer_answers = 1'b0;
  build_rx_ampdu(rate, 16, sn0, 100, 1600, psdu, mpdus);
  write_info(
      $sformatf(
      "rx_ampdu mac %h peer %h sn0 %0d count 16 basic 15", u_phy.mac_addr, u_phy.peer_addr, sn0));
  progress($sformatf("send an A-MPDU of 16 MPDUs, %0d octets", psdu.size()));
  u_phy.send_ppdu(rate, psdu);
  wait_psdus(1, 20000, "block ack");
  if (u_phy.psdus_sent != 0) begin
    progress($sformatf("block ack TXSTART %0d cycles after receive end", u_phy.last_txstart_latency
             ));
    if (u_phy.last_txstart_latency > 640 || u_phy.last_txstart_latency < 0) begin
      fail($sformatf("block ack TXSTART %0d cycles after receive end", u_phy.last_txstart_latency));
    end
    expect_equal("block ack PSDU length", u_phy.tx_psdu.size(), 32);
    expect_equal("block ack rate", u_phy.tx_vector.rate, nonht_rate(response_rate(rate, 8'h15)));
    if (u_phy.tx_psdu.size() == 32) begin
      expect_equal("block ack frame control", u_phy.tx_psdu[0], 8'h94);
      expect_equal("block ack SSN", get16(u_phy.tx_psdu, 18) >> 4, sn0);
      expect_equal("block ack bitmap", {
                   u_phy.tx_psdu[27],
                   u_phy.tx_psdu[26],
                   u_phy.tx_psdu[25],
                   u_phy.tx_psdu[24],
                   u_phy.tx_psdu[23],
                   u_phy.tx_psdu[22],
                   u_phy.tx_psdu[21],
                   u_phy.tx_psdu[20]
                   }, 64'hFFFF);
      if (!fcs_good(u_phy.tx_psdu, 0, 32)) fail("block ack FCS");
    end
  end
  wait_completions(RX_CPL_BASE, 16, 200000, "receive completions");
  check_rx_delivery(mpdus, sn0);
  dump_region("rx_cpl.txt", RX_CPL_BASE, 16 * 16);
endtask

// Send a peer PSDU and wait for the block's response, if one is due
task automatic rx_exchange(input phy_rate_t rate, input octets_t psdu, input bit response_due,
                           input int error_octet = -1, input rxend_error_e error_code = RXEND_OK);
  int unsigned sent_before;
  // Let a response to the previous PPDU leave the air first, because it
  // would be counted as this one and the peer would talk over this response
  while (u_phy.tx_active || u_dut.rsp_ca_resp_busy) @(posedge clk);
  sent_before = u_phy.psdus_sent;
  u_phy.send_ppdu(rate, psdu, 1'b0, error_octet, error_code);
  if (response_due) begin
    wait_psdus(sent_before + 1, 20000, "response");
    if (u_phy.psdus_sent > sent_before) begin
      progress($sformatf("response TXSTART %0d cycles after receive end", u_phy.last_txstart_latency
               ));
    end
  end else begin
    repeat (SIFS_CYC + 1000) @(posedge clk);
  end
endtask

// Dump the receive completions and count the delivered ones
task automatic finish_rx(input int unsigned delivered, input longint timeout);
  wait_completions(RX_CPL_BASE, delivered, timeout, "receive completions");
  repeat (20000) @(posedge clk);
  dump_region("rx_cpl.txt", RX_CPL_BASE, 16 * 128);
endtask

// Bad FCS, bad delimiters, a signature inside a payload and a PHY error
task automatic test_rx_errors();
  octets_t psdu;
  octets_t mpdus[$];
  int unsigned sns[$];
  int unsigned flags[$];
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  rx_setup(64, 6, 12'd4060);
  u_phy.peer_answers = 1'b0;
  write_info($sformatf(
             "rx_errors mac %h peer %h ssn 4060 hole_us 2000", u_phy.mac_addr, u_phy.peer_addr));

  // First A-MPDU with four damaged MPDUs and one decoy signature
  for (int i = 0; i < 24; i++) begin
    sns.push_back((4060 + i) % 4096);
    flags.push_back(
        i == 3 || i == 15 ? FLAG_BAD_FCS : i == 7 ? FLAG_BAD_DELIM | FLAG_FAKE_DELIM :
                    i == 12 ? FLAG_FAKE_DELIM : i == 19 ? FLAG_BAD_DELIM : 0);
  end
  build_rx_psdu(rate, sns, flags, 60, 900, psdu, mpdus);
  progress("A-MPDU of 24 with bad FCS, bad delimiters and a decoy signature");
  rx_exchange(rate, psdu, 1'b1);

  // Retries of the damaged ones and new SNs across the wrap
  sns   = '{4063, 4067, 4075, 4079};
  flags = '{0, 0, 0, 0};
  for (int i = 0; i < 16; i++) begin
    sns.push_back((4084 + i) % 4096);
    flags.push_back(0);
  end
  build_rx_psdu(rate, sns, flags, 60, 900, psdu, mpdus);
  progress("retries and new MPDUs across the wrap");
  rx_exchange(rate, psdu, 1'b1);

  // PHY error in the middle of the fourth MPDU
  sns.delete();
  flags.delete();
  for (int i = 0; i < 8; i++) begin
    sns.push_back(4 + i);
    flags.push_back(0);
  end
  build_rx_psdu(rate, sns, flags, 400, 400, psdu, mpdus);
  progress("PHY error in mid-MPDU");
  rx_exchange(rate, psdu, 1'b0, 3 * 432 + 200, RXEND_DECODE_ERR);
  finish_rx(40 + 3, 400000);
endtask

// A hole flushed by its timeout across the wrap, then a late retry (DR-3)
task automatic test_rx_hole();
  octets_t psdu;
  octets_t mpdus[$];
  int unsigned sns[$];
  int unsigned flags[$];
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  // Hole timeout longer than the PPDU, so the hole is reported before it is flushed
  rx_session_setup(0, 1, RX_TID, 12'd4064, 16'd700);
  rx_rings_setup(7, 128);
  u_phy.peer_answers = 1'b0;
  write_info($sformatf(
             "rx_hole mac %h peer %h ssn 4064 hole_us 700", u_phy.mac_addr, u_phy.peer_addr));
  for (int i = 0; i < 64; i++) begin
    sns.push_back((4064 + i) % 4096);
    flags.push_back(i == 6 ? FLAG_BAD_FCS : 0);
  end
  build_rx_psdu(rate, sns, flags, 60, 300, psdu, mpdus);
  progress("64 MPDUs from 4064 with 4070 lost");
  rx_exchange(rate, psdu, 1'b1);
  peer_pause(1000 * CYC_PER_US);

  // Late retry of 4070 with the next SNs, 38 in the slot 4070 used
  sns   = '{4070};
  flags = '{0};
  for (int i = 32; i < 39; i++) begin
    sns.push_back(i);
    flags.push_back(0);
  end
  build_rx_psdu(rate, sns, flags, 60, 300, psdu, mpdus);
  progress("late retry of 4070 with SNs 32 to 38");
  rx_exchange(rate, psdu, 1'b1);
  finish_rx(63 + 7, 400000);
endtask

// A BlockAckReq moves the window past a hole (DR-2)
task automatic test_rx_bar();
  octets_t psdu;
  octets_t mpdus[$];
  int unsigned sns[$];
  int unsigned flags[$];
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  rx_setup(64, 6, 12'd100);
  u_phy.peer_answers = 1'b0;
  write_info($sformatf("rx_bar mac %h peer %h ssn 100 hole_us 2000", u_phy.mac_addr, u_phy.peer_addr
             ));
  for (int i = 100; i <= 111; i++) begin
    sns.push_back(i);
    flags.push_back(i == 105 ? FLAG_BAD_FCS : 0);
  end
  build_rx_psdu(rate, sns, flags, 100, 1500, psdu, mpdus);
  progress("SNs 100 to 111 with 105 lost");
  rx_exchange(rate, psdu, 1'b1);
  progress("BlockAckReq to 120");
  peer_bar(12'd120);
  wait_psdus(2, 20000, "block ack to the BlockAckReq");
  sns   = '{175, 120, 121};
  flags = '{0, 0, 0};
  build_rx_psdu(rate, sns, flags, 100, 1500, psdu, mpdus);
  progress("SN 175 in the slot of 111, then 120 and 121");
  rx_exchange(rate, psdu, 1'b1);
  finish_rx(11 + 2, 400000);
endtask

// Transmit one A-MPDU from host descriptors
localparam logic [3:0] TX_TID = 4'd5;

task automatic tx_setup(input int unsigned count, input int unsigned min_len,
                        input int unsigned max_len, input logic [11:0] ssn, input phy_rate_t rate);
  int fd;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  tx_session_setup(0, 1, TX_TID, ssn);
  ring_setup(4, TX_RING_BASE, 8);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 8);
  u_phy.peer_open_session(TX_TID, ssn);
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "w");
  $fwrite(fd, "INFO mac %h peer %h tid %0d ssn %0d rate %h\n", u_phy.mac_addr, u_phy.peer_addr,
          TX_TID, ssn, rate);
  for (int i = 0; i < count; i++) begin
    tx_desc_t desc;
    int unsigned len;
    len = $urandom_range(max_len, min_len);
    desc =
        make_desc(1, TX_TID, TX_BUF_BASE + AXI_ADDR_W'(i) * 'h1000, len, 32'hC0DE_0000 + i, 1'b0);
    write_desc(TX_RING_BASE, 8, i, desc);
    $fwrite(fd, "MSDU %0d %0d %h ", i, len, desc.cookie);
    for (int k = 0; k < len; k++) $fwrite(fd, "%02h", u_mem.peek_byte(desc.buf_addr + k));
    $fwrite(fd, "\n");
  end
  $fclose(fd);
endtask

task automatic test_tx_ampdu();
  phy_rate_t rate;
  logic [11:0] ssn;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  ssn  = 12'd4093;
  tx_setup(8, 60, 1500, ssn, rate);
  progress("ring the doorbell for 8 MSDUs");
  reg_write(ring_host_reg(4), 32'd8);
  wait_psdus(1, 400000, "A-MPDU");
  if (u_phy.psdus_sent != 0) begin
    progress($sformatf("A-MPDU of %0d octets sent", u_phy.tx_psdu.size()));
    expect_equal("A-MPDU rate", u_phy.tx_vector.rate, rate);
    expect_equal("PSDU length is padded to the symbol", u_phy.tx_vector.psdu_length, psdu_padded(
                 rate, u_phy.tx_vector.apep_length));
  end
  wait_completions(TX_CPL_BASE, 8, 200000, "transmit completions");
  for (int i = 0; i < 8; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    expect_equal($sformatf("transmit completion %0d status", i), cpl.status, TXS_OK);
    expect_equal($sformatf("transmit completion %0d SN", i), cpl.sn, 12'(ssn + i));
    expect_equal($sformatf("transmit completion %0d cookie", i), cpl.cookie, 32'hC0DE_0000 + i);
    expect_equal($sformatf("transmit completion %0d ring", i), cpl.ring, 9'd4);
    expect_equal($sformatf("transmit completion %0d retries", i), cpl.retries, 4'd0);
  end
  dump_region("tx_cpl.txt", TX_CPL_BASE, 8 * 16);
endtask

// Busy medium, a collision and a lost block ack, then retries
task automatic test_tx_lost_ba();
  phy_rate_t rate;
  longint busy_end;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  tx_setup(8, 60, 1500, 12'd10, rate);
  u_phy.cca_external = 1;
  reg_write(ring_host_reg(4), 32'd8);
  progress("medium busy for 300 us after the doorbell");
  repeat (300 * CYC_PER_US) @(posedge clk);
  if (u_phy.psdus_sent != 0) fail("transmission while CCA was busy");
  u_phy.cca_external = 0;
  busy_end = cycle;
  u_phy.collide_next = 1'b1;
  wait_psdus(1, 400000, "first A-MPDU");
  if (u_phy.psdus_sent != 0 && u_phy.tx_preamble_start - busy_end < SIFS_CYC + 2 * SLOT_CYC) begin
    fail($sformatf("A-MPDU started %0d cycles after CCA idle", u_phy.tx_preamble_start - busy_end));
  end
  progress("first PPDU collided, the response to the next one is lost");
  u_phy.lost_response_percent = 100;
  wait_psdus(2, 400000, "second PPDU");
  u_phy.lost_response_percent = 0;
  progress("block ack lost, wait for the retry or BlockAckReq");
  wait_completions(TX_CPL_BASE, 8, 2000000, "transmit completions");
  for (int i = 0; i < 8; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    expect_equal($sformatf("completion %0d status", i), cpl.status, TXS_OK);
    expect_equal($sformatf("completion %0d SN", i), cpl.sn, 12'(10 + i));
    if (cpl.retries == 0 && u_phy.psdus_sent > 1 && u_phy.tx_vector.rate.format == FMT_VHT) begin
      fail($sformatf("completion %0d reports no retry after a lost block ack", i));
    end
  end
  progress($sformatf(
           "%0d PSDUs sent, %0d good MPDUs at the peer", u_phy.psdus_sent, u_phy.peer_mpdus_good));
  dump_region("tx_cpl.txt", TX_CPL_BASE, 8 * 16);
endtask

// A buffer read answered SLVERR: zero-length delimiters and a fetch error
task automatic test_tx_slverr();
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  tx_setup(8, 200, 1500, 12'd0, rate);
  u_mem.set_error_range(TX_BUF_BASE + 3 * 'h1000, TX_BUF_BASE + 3 * 'h1000 + 'hFFF,
                        AXI_RESP_SLVERR);
  write_info("tx_slverr error_msdu 3");
  reg_write(ring_host_reg(4), 32'd8);
  wait_psdus(1, 400000, "A-MPDU");
  wait_completions(TX_CPL_BASE, 8, 400000, "transmit completions");
  for (int i = 0; i < 8; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    if (cpl.cookie == 32'hC0DE_0003) begin
      expect_equal("status of the MSDU read with SLVERR", cpl.status, TXS_FETCH_ERROR);
    end else begin
      expect_equal($sformatf("completion %0d status", i), cpl.status, TXS_OK);
    end
  end
  dump_region("tx_cpl.txt", TX_CPL_BASE, 8 * 16);
endtask

// Management frames on the AC_VO ring: ACK, then a lost ACK and a retry (DR-6)
task automatic test_tx_mgmt();
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  ring_setup(AC_VO, TX_RING_BASE, 4);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 4);
  for (int i = 0; i < 2; i++) begin
    tx_desc_t desc;
    desc = make_desc(1, 4'd0, TX_BUF_BASE + AXI_ADDR_W'(i) * 'h1000, 40 + 10 * i, 32'hAA00_0000 + i,
                     1'b0);
    desc.kind = KIND_MGMT;
    desc.mgmt_subtype = 4'd1;
    write_desc(TX_RING_BASE, 4, i, desc);
  end
  progress("association response, acknowledged");
  reg_write(ring_host_reg(AC_VO), 32'd1);
  wait_completions(TX_CPL_BASE, 1, 400000, "first management completion");
  progress("second frame with its first ACK lost");
  u_phy.lost_response_percent = 100;
  reg_write(ring_host_reg(AC_VO), 32'd2);
  wait_psdus(2, 400000, "second management frame");
  // The peer decides on its ACK in the cycle of the transmit end, so keep the loss on past it
  repeat (16) @(posedge clk);
  u_phy.lost_response_percent = 0;
  wait_completions(TX_CPL_BASE, 2, 800000, "second management completion");
  for (int i = 0; i < 2; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    expect_equal($sformatf("management completion %0d status", i), cpl.status, TXS_OK);
    expect_equal($sformatf("management completion %0d cookie", i), cpl.cookie, 32'hAA00_0000 + i);
    expect_equal($sformatf("management completion %0d ring", i), cpl.ring, 9'(AC_VO));
    expect_equal($sformatf("management completion %0d retries", i), cpl.retries, 4'(i));
  end
  if (u_phy.psdus_sent < 3)
    fail($sformatf("%0d PSDUs, the lost ACK was not retried", u_phy.psdus_sent));
endtask

// Reset with reads and a write burst in flight
task automatic test_reset_mid();
  logic [31:0] data;
  axi_resp_e resp;
  longint start;
  phy_rate_t rate;
  octets_t psdu;
  octets_t mpdus[$];
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  tx_setup(48, 1000, 2000, 12'd0, rate);
  u_mem.latency_min = 200;
  u_mem.latency_max = 800;
  rx_session_setup(0, 1, RX_TID, 12'd0, 16'd2000);
  rx_rings_setup(5, 32);
  build_rx_ampdu(rate, 8, 12'd0, 1000, 1500, psdu, mpdus);
  fork
    u_phy.send_ppdu(rate, psdu, 1'b1);
  join_none

  // Post the transmit frames once receive data is being written, because the
  // builder reads ahead and would finish its reads before the first write
  progress("wait for the first receive write burst");
  start = cycle;
  while (u_mem.beat_index == 0 && cycle - start < 300000) @(posedge clk);
  reg_write(ring_host_reg(4), 32'd48);

  // Wait for reads outstanding and a write burst cut in the middle
  progress("wait for reads and a write burst in flight");
  start = cycle;
  while (!(u_mem.outstanding_reads > 0 && u_mem.beat_index > 0) && cycle - start < 300000)
    @(posedge clk);
  if (cycle - start >= 300000) fail("never saw reads and a write burst in flight together");
  progress(
      $sformatf(
      "reset with %0d reads outstanding, write beat %0d", u_mem.outstanding_reads, u_mem.beat_index
      ));
  apply_reset($urandom_range(30, 5));
  progress($sformatf("host memory dropped %0d transactions", u_mem.dropped_at_reset));
  reg_read_resp(REG_ID, data, resp);
  expect_equal("ID after reset in mid-traffic", data, 32'h434C_4D41);
  reg_read(ring_host_reg(4), data);
  expect_equal("ring index cleared by reset", data, 32'h0);

  // Nothing stale may arrive after reset
  start = cycle;
  while (cycle - start < 5000) begin
    @(posedge clk);
    if (mac_mem_ar_valid || mac_mem_aw_valid || mac_mem_w_valid) begin
      fail("AXI request after reset with every ring disabled");
      break;
    end
  end
  if (mac_phy_txstart_valid) fail("transmit start after reset with nothing configured");
endtask

// RREADY stays high under heavy transmit fetch
task automatic test_rready_heavy();
  phy_rate_t rate;
  rate = SMALL_BUILD ? vht_rate(9, 2, BW_80, 1'b1, 1'b1) : vht_rate(9, 4, BW_160, 1'b1, 1'b1);
  tx_setup(64, 1400, 2304, 12'd100, rate);
  u_mem.latency_min = 4;
  u_mem.latency_max = 20;
  u_mem.rvalid_gap_percent = 0;
  u_mem.ready_percent = 100;
  reg_write(ring_host_reg(4), 32'd64);
  wait_psdus(1, 600000, "A-MPDU");
  // The first PSDU is the RTS, and the small build's A-MPDU takes about 1,150 us after it
  wait_completions(TX_CPL_BASE, 64, 600000, "transmit completions");
  progress($sformatf(
           "%0d reads, at most %0d outstanding", u_mem.reads_taken, u_mem.max_outstanding_reads));
endtask

// Block-ack TXSTART after 64 MPDUs of 11,454 octets
task automatic test_ba_latency();
  int unsigned mpdu_len;
  octets_t psdu;
  octets_t mpdus[$];
  phy_rate_t rate;
  rate = SMALL_BUILD ? vht_rate(9, 2, BW_80, 1'b1, 1'b1) : vht_rate(9, 4, BW_160, 1'b1, 1'b1);
  mpdu_len = SMALL_BUILD ? 7991 : 11454;
  watchdog_cycles = 8000000;
  rx_setup(64, 6, 12'd0);
  u_phy.peer_answers = 1'b0;
  // Keep the small build's PPDU inside 5,484 us with 7,991-octet MPDUs
  build_rx_ampdu(rate, 64, 12'd0, mpdu_len - 30, mpdu_len - 30, psdu, mpdus);
  progress($sformatf("send 64 MPDUs of %0d octets", mpdus[0].size()));
  u_phy.send_ppdu(rate, psdu);
  wait_psdus(1, 20000, "block ack");
  progress($sformatf("block ack TXSTART %0d cycles after receive end", u_phy.last_txstart_latency));
  write_info($sformatf("ba_latency %0d", u_phy.last_txstart_latency));
  if (u_phy.psdus_sent == 0 || u_phy.last_txstart_latency > 640 || u_phy.last_txstart_latency < 0) begin
    fail($sformatf("block ack TXSTART latency %0d, bound 640", u_phy.last_txstart_latency));
  end
  if (u_phy.tx_psdu.size() == 32) begin
    expect_equal("bitmap of 64 MPDUs", {
                 u_phy.tx_psdu[27],
                 u_phy.tx_psdu[26],
                 u_phy.tx_psdu[25],
                 u_phy.tx_psdu[24],
                 u_phy.tx_psdu[23],
                 u_phy.tx_psdu[22],
                 u_phy.tx_psdu[21],
                 u_phy.tx_psdu[20]
                 }, '1);
  end
  wait_completions(RX_CPL_BASE, 64, 2000000, "receive completions");
endtask

// Saturated AC_BE goodput of a worked example. The session uses TID 0, so it contends as AC_BE
// and each PPDU starts its own TXOP.
localparam logic [3:0] GOODPUT_TID = 4'd0;

task automatic test_goodput(input int unsigned example);
  phy_rate_t rate;
  int unsigned msdus_per_mpdu;
  int unsigned ppdus;
  int unsigned total;
  int unsigned queued;
  int fd;
  // Run 32 exchanges of ten MPDUs. They give 31 backoff gaps, and the checker needs at
  // least 30 to bound the mean backoff within three standard errors of 7.5 slots.
  ppdus = 32;
  if (example == 1) begin
    rate = vht_rate(9, 3, BW_80, 1'b1, 1'b1);
    msdus_per_mpdu = 5;
  end else begin
    rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
    msdus_per_mpdu = 1;
  end
  total = ppdus * 10 * msdus_per_mpdu;
  watchdog_cycles = 16000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_MAX_MPDUS, 32'd10);
  reg_write(REG_EDCA_BE, 32'h0000_0A42);
  reg_write(REG_BASIC_RATES, 32'hFF);
  station_setup(1, u_phy.peer_addr, rate, msdus_per_mpdu > 1 ? MAX_MPDU_7991 : MAX_MPDU_3895,
                msdus_per_mpdu > 1);
  tx_session_setup(0, 1, GOODPUT_TID, 12'd0);
  ring_setup(4, TX_RING_BASE, 12);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 12);
  u_phy.peer_open_session(GOODPUT_TID, 12'd0);
  for (int i = 0; i < total; i++) begin
    tx_desc_t desc;
    desc = make_desc(1, GOODPUT_TID, TX_BUF_BASE + AXI_ADDR_W'(i) * 'h800, 1500, 32'hB0_0000 + i,
                     1'b1);
    write_desc(TX_RING_BASE, 12, i, desc);
  end
  fd = $fopen({out_dir, "/goodput.txt"}, "w");
  $fwrite(fd, "example %0d msdus %0d per_mpdu %0d rate %h\n", example, total, msdus_per_mpdu, rate);
  $fclose(fd);
  progress($sformatf("queue %0d MSDUs of 1,500 octets, four PPDUs ahead", total));

  // Keep two to four PPDUs queued ahead of the completions, one per MPDU
  queued = 40;
  reg_write(ring_host_reg(4), 32'(queued * msdus_per_mpdu));
  while (queued < ppdus * 10 && errors == 0) begin
    wait_completions(TX_CPL_BASE, queued - 20, 4000000, "transmit completions", 2000000);
    queued = (queued + 20 > ppdus * 10) ? ppdus * 10 : queued + 20;
    reg_write(ring_host_reg(4), 32'(queued * msdus_per_mpdu));
  end
  if (errors == 0)
    wait_completions(TX_CPL_BASE, ppdus * 10, 4000000, "transmit completions", 2000000);
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));
endtask

`include "tb_tests_host.svh"
`include "tb_tests_tx_plan.svh"

`include "tb_tests_regs.svh"
`include "tb_tests_tx_access.svh"
`include "tb_tests_corner.svh"
`include "tb_tests_rx.svh"
`include "tb_tests_keys.svh"
`include "tb_tests_crypto.svh"
`include "tb_tests_crypto_retry.svh"
`include "tb_tests_crypto_ring.svh"
`include "tb_tests_crypto_rx_peak.svh"
`include "tb_tests_tx_tail.svh"
`include "tb_tests_rx_take.svh"
`include "tb_tests_cpl_halt.svh"
`include "tb_tests_octets_rekey.svh"
`include "tb_tests_txop_used.svh"
`include "tb_tests_rx_ack.svh"
`include "tb_tests_tx_window.svh"
`include "tb_tests_tx_drr.svh"
`include "tb_tests_tx_group_ecc.svh"
`include "tb_tests_tx_ring.svh"
`include "tb_tests_stress.svh"
`include "tb_tests_counters.svh"
`include "tb_tests_read_err.svh"
`include "tb_tests_tx_life.svh"
`include "tb_tests_tx_silent.svh"
`include "tb_tests_session_setup.svh"
`include "tb_tests_session_rewrite.svh"
`include "tb_tests_session_write_start.svh"
`include "tb_tests_session_write.svh"
`include "tb_tests_session_write_count.svh"
`include "tb_tests_session_write_bar.svh"
`include "tb_tests_bar_wait.svh"
`include "tb_tests_peak_host.svh"
`include "tb_tests_ring_burst.svh"
`include "tb_tests_ring_txop.svh"
`include "tb_tests_ring_plan.svh"
`include "tb_tests_late_start.svh"
`include "tb_tests_nav.svh"
`include "tb_tests_frame_kinds.svh"
`include "tb_tests_rx_setup.svh"
`include "tb_tests_counters_model.svh"
`include "tb_tests_stress_mix.svh"
`include "tb_tests_ring_rules.svh"
`include "tb_tests_key_retry.svh"
`include "tb_tests_rx_refused.svh"
`include "tb_tests_nonht_ack.svh"

task automatic run_test(input string name);
  // Run each test in a process of its own. Verilator then emits each one as a separate
  // function, so the C++ of the tests is split across files and compiles in parallel.
  case (name)
    "host_rx_ecc": fork test_host_rx_ecc(); join
    "host_scrub": fork test_host_scrub(); join
    "host_write_err": fork test_host_write_err(); join
    "host_tx_ecc": fork test_host_tx_ecc(); join
    "host_ring_err": fork test_host_ring_err(); join
    "host_read_err": fork test_host_read_err(); join
    "tx_read_err_chain": fork test_tx_read_err_chain(); join
    "tx_chain_long": fork test_tx_chain_long(); join
    "tx_buf_tail_ring": fork test_tx_buf_tail_ring(); join
    "tx_buf_tail_session": fork test_tx_buf_tail_session(); join
    "tx_buf_tail_amsdu": fork test_tx_buf_tail_amsdu(); join
    "rx_dup_no_buffer": fork test_rx_dup_no_buffer(); join
    "rx_disabled": fork test_rx_disabled(); join
    "cpl_halt_inflight": fork test_cpl_halt_inflight(); join
    "cnt_tx_octets_rekey": fork test_cnt_tx_octets_rekey(); join
    "tx_txop_used": fork test_tx_txop_used(); join
    "cnt_station": fork test_cnt_station(); join
    "host_rx_single_session": fork test_host_rx_single_session(); join
    "reg_smoke": fork test_reg_smoke(); join
    "rx_ampdu": fork test_rx_ampdu(); join
    "rx_errors": fork test_rx_errors(); join
    "rx_hole": fork test_rx_hole(); join
    "rx_bar": fork test_rx_bar(); join
    "rx_slot_refused": fork test_rx_slot_refused(); join
    "rx_slot_refused_stall": fork test_rx_slot_refused_stall(); join
    "tx_ampdu": fork test_tx_ampdu(); join
    "tx_lost_ba": fork test_tx_lost_ba(); join
    "tx_slverr": fork test_tx_slverr(); join
    "tx_mgmt": fork test_tx_mgmt(); join
    "tx_ring_burst": fork test_tx_ring_burst(); join
    "tx_ring_drop_full": fork test_tx_ring_drop_full(); join
    "reset_mid": fork test_reset_mid(); join
    "rready_heavy": fork test_rready_heavy(); join
    "ba_latency": fork test_ba_latency(); join
    "goodput_ex1": fork test_goodput(1); join
    "goodput_ex3": fork test_goodput(3); join
    "tx_foreign_ba": fork test_tx_foreign_ba(); join
    "tx_rts_noanswer": fork test_tx_rts_noanswer(); join
    "tx_txop_rts": fork test_tx_txop_rts(); join
    "tx_collision": fork test_tx_collision(); join
    "tx_cca_slot": fork test_tx_cca_slot(); join
    "tx_cca_nonht": fork test_tx_cca_nonht(); join
    "tx_retry_cont": fork test_tx_retry_cont(); join
    "tx_peak": fork test_tx_peak(); join
    "tx_retry_next": fork test_tx_retry_next(); join
    "irq_coalesce": fork test_irq_coalesce(); join
    "cnt_rx": fork test_cnt_rx(); join
    "cnt_tx": fork test_cnt_tx(); join
    "cnt_pending": fork test_cnt_pending(); join
    "corner_sn_wrap_rx": fork test_corner_sn_wrap_rx(); join
    "corner_sn_wrap_tx": fork test_corner_sn_wrap_tx(); join
    "corner_bar_past": fork test_corner_bar_past(); join
    "corner_eof_pad": fork test_corner_eof_pad(); join
    "corner_sig_payload": fork test_corner_sig_payload(); join
    "rx_cts_cca": fork test_rx_cts_cca(); join
    "rx_group_bss": fork test_rx_group_bss(); join
    "rx_teardown_inflight": fork test_rx_teardown_inflight(); join
    "rx_ba_tail": fork test_rx_ba_tail(); join
    "rx_resp_rates": fork test_rx_resp_rates(); join
    "rx_few_buffers": fork test_rx_few_buffers(); join
    "key_write": fork test_key_write(); join
    "crypto_tx_ccmp": fork test_crypto_tx(CRYPTO_CCMP); join
    "crypto_tx_gcmp": fork test_crypto_tx(CRYPTO_GCMP); join
    "crypto_rx_ccmp": fork test_crypto_rx(CRYPTO_CCMP); join
    "crypto_rx_gcmp": fork test_crypto_rx(CRYPTO_GCMP); join
    "crypto_key_replace": fork test_crypto_key_replace(); join
    "crypto_key_switch": fork test_crypto_key_switch(); join
    "crypto_rx_group": fork test_crypto_rx_group(); join
    "crypto_group": fork test_crypto_group(); join
    "crypto_replay_mic": fork test_crypto_replay_mic(); join
    "crypto_ba_latency": fork test_crypto_ba_latency(); join
    "crypto_rx_peak_gcmp": fork test_crypto_rx_peak_gcmp(); join
    "crypto_tx_peak": fork test_crypto_tx_peak(); join
    "crypto_tx_retry": fork test_crypto_tx_retry(); join
    "rx_old_single": fork test_rx_old_single(); join
    "rx_released_dup": fork test_rx_released_dup(); join
    "rx_first_limit": fork test_rx_first_limit(); join
    "rx_session_churn": fork test_rx_session_churn(); join
    "tx_window_full": fork test_tx_window_full(); join
    "tx_drr_two": fork test_tx_drr_two(); join
    "tx_group_ecc": fork test_tx_group_ecc(); join
    "tx_underrun_fetch": fork test_tx_underrun_fetch(); join
    "tx_late_sweep": fork test_tx_late_sweep(); join
    "crypto_tx_peak_64": fork test_crypto_tx_peak_64(); join
    "crypto_rx_peak_gcmp_64": fork test_crypto_rx_peak_gcmp_64(); join
    "crypto_key_on_air": fork test_crypto_key_on_air(); join
    "crypto_key_plain": fork test_crypto_key_plain(); join
    "crypto_rx_group_plain": fork test_crypto_rx_group_plain(); join
    "crypto_key_gen_wrap": fork test_crypto_key_gen_wrap(); join
    "cnt_responses": fork test_cnt_responses(); join
    "cnt_drops": fork test_cnt_drops(); join
    "cnt_lifetime": fork test_cnt_lifetime(); join
    "cnt_collision": fork test_cnt_collision(); join
    "rx_replay_nonqos": fork test_rx_replay_nonqos(); join
    "rx_key_old": fork test_rx_key_old(); join
    "rx_ring_restart": fork test_rx_ring_restart(); join
    "cnt_category": fork test_cnt_category(); join
    "tx_lifetime_loss": fork test_tx_lifetime_loss(); join
    "tx_ring_lifetime": fork test_tx_ring_lifetime(); join
    "tx_silent_peers": fork test_tx_silent_peers(); join
    "tx_session_end_held": fork test_tx_session_end_held(); join
    "tx_session_reset_bar": fork test_tx_session_reset_bar(); join
    "tx_session_reset_timeout": fork test_tx_session_reset_timeout(); join
    "tx_session_rewrite_sweep": fork test_tx_session_rewrite_sweep(); join
    "tx_session_rewrite_unsent": fork test_tx_session_rewrite_unsent(); join
    "tx_session_write_start": fork test_tx_session_write_start(); join
    "tx_session_write_rts": fork test_tx_session_write_rts(); join
    "tx_session_write_txop": fork test_tx_session_write_txop(); join
    "tx_session_write_other": fork test_tx_session_write_other(); join
    "tx_nonht_session_ack": fork test_tx_nonht_session_ack(); join
    "tx_session_write_rts_count": fork test_tx_session_write_rts_count(); join
    "tx_session_write_bar": fork test_tx_session_write_bar(); join
    "tx_bar_after_drop": fork test_tx_bar_after_drop(); join
    "tx_peak_64": fork test_tx_peak_64(); join
    "tx_peak_1500": fork test_tx_peak_1500(); join
    "tx_life_on_air": fork test_tx_life_on_air(); join
    "tx_bar_sweep_wait": fork test_tx_bar_sweep_wait(); join
    "ring_burst_txop": fork test_ring_burst_txop(); join
    "ring_burst_lost_ack": fork test_ring_burst_lost_ack(); join
    "ring_drop_cpl_full": fork test_ring_drop_cpl_full(); join
    "ring_refetch_err": fork test_ring_refetch_err(); join
    "ring_rewrite": fork test_ring_rewrite(); join
    "ring_cpl_halt": fork test_ring_cpl_halt(); join
    "ring_burst_retry_mid": fork test_ring_burst_retry_mid(); join
    "ring_burst_drop_race": fork test_ring_burst_drop_race(); join
    "ring_burst_txop_split": fork test_ring_burst_txop_split(); join
    "ring_burst_group_mix": fork test_ring_burst_group_mix(); join
    "ring_group_empty": fork test_ring_group_empty(); join
    "ring_burst_key_write": fork test_ring_burst_key_write(); join
    "ring_nonht_rekey": fork test_ring_nonht_rekey(); join
    "ring_lifetime": fork test_ring_lifetime(); join
    "ring_burst_ring_write": fork test_ring_burst_ring_write(); join
    "ring_drop_key_mix": fork test_ring_drop_key_mix(); join
    "ring_restart_waiting": fork test_ring_restart_waiting(); join
    "rx_late_start": fork test_rx_late_start(); join
    "tx_retry_bit": fork test_tx_retry_bit(); join
    "tx_retries_field": fork test_tx_retries_field(); join
    "nav_cf_end": fork test_nav_cf_end(); join
    "nav_rts_reset": fork test_nav_rts_reset(); join
    "rx_spp_amsdu": fork test_rx_spp_amsdu(); join
    "tx_spp_amsdu": fork test_tx_spp_amsdu(); join
    "rx_four_addr": fork test_rx_four_addr(); join
    "rx_setup_other_sta": fork test_rx_setup_other_sta(); join
    "rx_group_unprot": fork test_rx_group_unprot(); join
    "cnt_drop_session": fork test_cnt_drop_session(); join
    "cnt_ecc_model": fork test_cnt_ecc_model(); join
    "cnt_mic_short": fork test_cnt_mic_short(); join
    "cnt_rx_cut": fork test_cnt_rx_cut(); join
    "tx_plain_then_key": fork test_tx_plain_then_key(); join
    "crypto_group_rekey": fork test_crypto_group_rekey(CRYPTO_CCMP); join
    "crypto_group_rekey_gcmp": fork test_crypto_group_rekey(CRYPTO_GCMP); join
    "crypto_group_rekey_nonht": fork test_crypto_group_rekey(CRYPTO_CCMP, 1'b1); join
    "tx_group_empty": fork test_tx_group_empty(); join
    "stress_mix": fork test_stress_mix(); join
    "stress_rx": fork test_stress_rx(); join
    "ring_rts_fail": fork test_ring_rts_fail(); join
    "ring_cpl_full_retry": fork test_ring_cpl_full_retry(); join
    "ring_rekey_staged": fork test_ring_rekey_staged(); join
    "ring_group_refetch": fork test_ring_group_refetch(); join
    "tx_key_invalid_retry": fork test_tx_key_invalid_retry(); join
    "tx_key_valid_late": fork test_tx_key_valid_late(); join
    "tx_life_carry_long": fork test_tx_life_carry_long(); join
    "cpl_halt_twice": fork test_cpl_halt_twice(); join
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
