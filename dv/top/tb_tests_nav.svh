// NAV reset by CF-End and by the RTS rule

localparam logic [47:0] NAV_OTHER_ADDR = 48'h05_00_00_00_44_02;
localparam logic [47:0] NAV_OTHER_BSSID = 48'h06_00_00_00_44_02;
localparam logic [15:0] NAV_DURATION_US = 16'd1000;
localparam int unsigned NAV_RING_SIZE_EXP = 4;

// CF-End from another BSS, broadcast RA
function automatic octets_t nav_cf_end_frame(input logic [47:0] bssid);
  octets_t frame;
  frame.push_back(8'hE4);
  frame.push_back(8'h00);
  push16(frame, 16'd0);
  push_addr(frame, 48'hFF_FF_FF_FF_FF_FF);
  push_addr(frame, bssid);
  append_fcs(frame);
  return frame;
endfunction

// Data frame from the peer to another station with the Duration given
function automatic octets_t nav_other_data(input logic [15:0] duration, input logic [11:0] sn);
  octets_t frame;
  frame = rx_data_frame(NAV_OTHER_ADDR, u_phy.peer_addr, NAV_OTHER_BSSID, 2'b01, sn, 40);
  frame[2] = duration[7:0];
  frame[3] = duration[15:8];
  repeat (4) void'(frame.pop_back());
  append_fcs(frame);
  return frame;
endfunction

// Send one peer PPDU starting no earlier than start_cycle and log it for the checker
task automatic nav_send(input phy_rate_t rate, input octets_t psdu, input longint start_cycle,
                        input string what);
  int fd;
  while (u_phy.tx_active || cycle < start_cycle) @(posedge clk);
  u_phy.send_ppdu(rate, psdu);
  fd = $fopen({out_dir, "/cnt_air.txt"}, "a");
  $fwrite(fd, "PPDU %h -1 0 %0d ", rate, u_phy.last_rxend_cycle);
  foreach (psdu[i]) $fwrite(fd, "%02h", psdu[i]);
  $fwrite(fd, "\n");
  $fclose(fd);
  progress($sformatf("%s, receive end %0d", what, u_phy.last_rxend_cycle));
endtask

// Let a response SIFS after the last reception go out and end
task automatic nav_settle();
  repeat (SIFS_CYC + 1000) @(posedge clk);
  while (u_phy.tx_active) @(posedge clk);
endtask

// One station, receive rings, the AC_VO ring with one QoS data frame ready in its first slot
task automatic nav_setup(input string name);
  tx_desc_t desc;
  apply_reset($urandom_range(40, 8));
  clear_file("cnt_air.txt");
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, vht_rate(7, 2, BW_40, 1'b1, 1'b1), MAX_MPDU_11454, 1'b0);
  rx_rings_setup(4, 16);
  ring_setup(int'(AC_VO), TX_RING_BASE, NAV_RING_SIZE_EXP);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, NAV_RING_SIZE_EXP);
  desc = make_desc(1, 4'd6, TX_BUF_BASE, 300, 32'hAB00_0001, 1'b0);
  write_desc(TX_RING_BASE, NAV_RING_SIZE_EXP, 0, desc);
  write_info($sformatf("%s mac %h peer %h other %h aifsn_vo 2 cwmin_vo 3 basic 15", name,
                       u_phy.mac_addr, u_phy.peer_addr, NAV_OTHER_ADDR));
endtask

// Wait for the AC_VO frame's completion and dump what the checker reads
task automatic nav_finish();
  wait_completions(TX_CPL_BASE, 1, 2000000, "AC_VO completion");
  repeat (2000) @(posedge clk);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 16 * 2);
  regs_dump_counters("counters.txt");
endtask

// A CF-End resets the NAV: an RTS is answered again, and a waiting TXOP starts after it
task automatic test_nav_cf_end();
  phy_rate_t rate;
  longint mark;
  rate = nonht_rate(4'd4);
  watchdog_cycles = 3000000;
  nav_setup("nav_cf_end");

  // Probe the NAV with RTS frames around a CF-End
  nav_send(rate, nav_other_data(NAV_DURATION_US, 12'd1), cycle, "data to another station sets the NAV");
  mark = u_phy.last_rxend_cycle;
  nav_send(rate, rx_rts_frame(u_phy.mac_addr, u_phy.peer_addr, 16'd300), mark + 100 * CYC_PER_US,
           "RTS with the NAV set");
  nav_settle();
  nav_send(rate, nav_cf_end_frame(NAV_OTHER_BSSID), mark + 200 * CYC_PER_US, "CF-End");
  nav_send(rate, rx_rts_frame(u_phy.mac_addr, u_phy.peer_addr, 16'd300), mark + 300 * CYC_PER_US,
           "RTS after the CF-End");
  nav_settle();

  // A frame queued behind the NAV starts its TXOP after the CF-End, not at the NAV end
  mark = cycle + 100 * CYC_PER_US;
  nav_send(rate, nav_other_data(NAV_DURATION_US, 12'd2), mark, "data to another station sets the NAV again");
  mark = u_phy.last_rxend_cycle;
  progress("queue one QoS data frame on AC_VO behind the NAV");
  reg_write(ring_host_reg(int'(AC_VO)), 32'd1);
  nav_send(rate, nav_cf_end_frame(NAV_OTHER_BSSID), mark + 300 * CYC_PER_US, "CF-End");
  nav_finish();
endtask

// An RTS that set the NAV and is followed by no reception lets the NAV go after the timeout
task automatic test_nav_rts_reset();
  phy_rate_t rate;
  longint mark;
  rate = nonht_rate(4'd4);
  watchdog_cycles = 3000000;
  nav_setup("nav_rts_reset");

  // A reception inside the timeout keeps the NAV of the RTS
  nav_send(rate, rx_rts_frame(NAV_OTHER_ADDR, u_phy.peer_addr, NAV_DURATION_US), cycle,
           "RTS to another station sets the NAV");
  mark = u_phy.last_rxend_cycle;
  nav_send(rate, nav_other_data(16'd0, 12'd3), mark + 20 * CYC_PER_US,
           "data to another station starts inside the timeout");
  nav_send(rate, rx_rts_frame(u_phy.mac_addr, u_phy.peer_addr, 16'd300), mark + 300 * CYC_PER_US,
           "RTS while the NAV of the first RTS runs");
  nav_settle();

  // No reception after the RTS, so the NAV is reset before the probe
  mark = mark + (longint'(NAV_DURATION_US) + 100) * CYC_PER_US;
  nav_send(rate, rx_rts_frame(NAV_OTHER_ADDR, u_phy.peer_addr, NAV_DURATION_US), mark,
           "RTS to another station, nothing follows");
  mark = u_phy.last_rxend_cycle;
  nav_send(rate, rx_rts_frame(u_phy.mac_addr, u_phy.peer_addr, 16'd300), mark + 200 * CYC_PER_US,
           "RTS after the timeout");
  nav_settle();

  // A frame queued behind the NAV of an RTS starts its TXOP after the timeout
  mark = mark + (longint'(NAV_DURATION_US) + 100) * CYC_PER_US;
  nav_send(rate, rx_rts_frame(NAV_OTHER_ADDR, u_phy.peer_addr, NAV_DURATION_US), mark,
           "RTS to another station, then the AC_VO doorbell");
  reg_write(ring_host_reg(int'(AC_VO)), 32'd1);
  nav_finish();
endtask
