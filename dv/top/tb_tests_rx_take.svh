// Receive MPDUs that must not be taken, or must be taken on their retry

localparam logic [3:0] TAKE_TID = 4'd6;
localparam int unsigned TAKE_BODY = 90;

// QoS data from the peer to the own address, To DS set, logged for the checker
function automatic octets_t take_frame(input logic [11:0] sn, input bit retry);
  octets_t frame;
  int fd;
  frame.push_back(8'h88);
  frame.push_back(retry ? 8'h09 : 8'h01);
  push16(frame, 16'd0);
  push_addr(frame, u_phy.mac_addr);
  push_addr(frame, u_phy.peer_addr);
  push_addr(frame, u_phy.mac_addr);
  push16(frame, {sn, 4'd0});
  push16(frame, {12'd0, TAKE_TID});
  for (int i = 0; i < TAKE_BODY; i++) frame.push_back(8'(sn * 7 + i));
  append_fcs(frame);
  fd = $fopen({out_dir, "/take_frames.txt"}, "a");
  $fwrite(fd, "FRAME %0d %0d ", sn, retry);
  foreach (frame[i]) $fwrite(fd, "%02h", frame[i]);
  $fwrite(fd, "\n");
  $fclose(fd);
  return frame;
endfunction

// Send one non-HT frame and wait out the time of its ACK; returns whether the block answered
task automatic take_send(input phy_rate_t rate, input octets_t frame, output bit answered);
  int unsigned sent_before;
  while (u_phy.tx_active) @(posedge clk);
  sent_before = u_phy.psdus_sent;
  u_phy.send_ppdu(rate, frame);
  repeat (SIFS_CYC + 30 * CYC_PER_US) @(posedge clk);
  answered = u_phy.psdus_sent > sent_before;
  if (answered && !(u_phy.tx_psdu.size() == 14 && u_phy.tx_psdu[0] == 8'hD4)) begin
    fail($sformatf("answer of %0d octets, frame control %h, is not an ACK", u_phy.tx_psdu.size(),
                   u_phy.tx_psdu[0]));
  end
endtask

// Dump the receive completions and the first buffers for the checker
task automatic take_dump(input int unsigned buffers);
  repeat (20000) @(posedge clk);
  dump_region("rx_cpl.txt", RX_CPL_BASE, 16 * 16);
  for (int i = 0; i < buffers; i++) begin
    dump_region($sformatf("rx_buf%0d.txt", i), RX_BUF_BASE + AXI_ADDR_W'(i) * RX_BUF_STRIDE, 256);
  end
endtask

// A retry of an MPDU dropped for lack of a host buffer is stored once a buffer is free
task automatic test_rx_dup_no_buffer();
  localparam logic [11:0] SN = 12'd3294;
  phy_rate_t rate;
  bit answered;
  rate = nonht_rate(4'd7);
  watchdog_cycles = 1000000;
  apply_reset($urandom_range(40, 8));
  clear_file("take_frames.txt");
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_3895, 1'b0);
  rx_rings_setup(4, 0);
  u_phy.peer_answers = 1'b0;
  write_info($sformatf("take mac %h peer %h station 1 tid %0d sn %0d", u_phy.mac_addr,
                       u_phy.peer_addr, TAKE_TID, SN));

  progress("no host buffer: SN 3294 sent, then sent again with Retry");
  take_send(rate, take_frame(SN, 1'b0), answered);
  if (answered) fail("SN 3294 acknowledged with no host buffer");
  take_send(rate, take_frame(SN, 1'b1), answered);
  if (answered) fail("retry of SN 3294 acknowledged with no host buffer");

  progress("16 buffers posted, SN 3294 again with Retry, then SN 3295");
  reg_write(ring_host_reg(REG_RING_RX_BUF), 32'd16);
  repeat (50 * CYC_PER_US) @(posedge clk);
  take_send(rate, take_frame(SN, 1'b1), answered);
  if (!answered) fail("retry of SN 3294 not acknowledged with buffers free");
  take_send(rate, take_frame(SN + 12'd1, 1'b0), answered);
  if (!answered) fail("SN 3295 not acknowledged");
  wait_completions(RX_CPL_BASE, 2, 200000, "receive completions");
  take_dump(2);
  for (int i = 0; i < 2; i++) begin
    rx_cpl_t cpl;
    cpl = peek128(RX_CPL_BASE + 16 * i);
    expect_equal($sformatf("completion %0d SN", i), cpl.sn, SN + 12'(i));
    expect_equal($sformatf("completion %0d status", i), cpl.status, RXS_OK);
  end
endtask

// RX_ENABLE clear: a received MPDU to the own address is not taken
task automatic test_rx_disabled();
  phy_rate_t rate;
  bit answered;
  rx_cpl_t cpl;
  rate = nonht_rate(4'd7);
  watchdog_cycles = 600000;
  apply_reset($urandom_range(40, 8));
  clear_file("take_frames.txt");
  basic_setup(CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_3895, 1'b0);
  rx_rings_setup(4, 16);
  u_phy.peer_answers = 1'b0;
  write_info($sformatf("take mac %h peer %h station 1 tid %0d sn 100", u_phy.mac_addr,
                       u_phy.peer_addr, TAKE_TID));
  progress("CTRL holds TX_ENABLE only, the peer sends SN 100");
  take_send(rate, take_frame(12'd100, 1'b0), answered);
  if (answered) fail("MPDU acknowledged with RX_ENABLE clear");
  repeat (200 * CYC_PER_US) @(posedge clk);
  cpl = peek128(RX_CPL_BASE);
  if (cpl.phase) fail($sformatf("receive completion of SN %0d with RX_ENABLE clear", cpl.sn));
  take_dump(1);
endtask
