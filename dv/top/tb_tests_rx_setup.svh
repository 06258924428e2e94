// Receive session entry taken over by another station

localparam logic [47:0] SETUP_STATION2_ADDR = 48'h0B_00_00_00_66_02;
localparam logic [3:0] SETUP_TID2 = 4'd3;
localparam logic [11:0] SETUP_SSN2 = 12'd100;

// Log one peer A-MPDU for the checker, then send it
task automatic setup_send(input logic [47:0] ta, input logic [3:0] tid, input int unsigned sns[$],
                          input int unsigned lost, input bit response_due);
  phy_rate_t rate;
  octets_t psdu;
  int fd;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  fd = $fopen({out_dir, "/setup_sent.txt"}, "a");
  foreach (sns[i]) begin
    octets_t mpdu;
    mpdu = qos_data_frame(u_phy.mac_addr, ta, 12'(sns[i]), tid, 200 + 50 * i, 8'(sns[i] * 3));
    $fwrite(fd, "MPDU %h %0d %0d %0d ", ta, tid, sns[i], i == lost);
    for (int k = 0; k < mpdu.size() - 4; k++) $fwrite(fd, "%02h", mpdu[k]);
    $fwrite(fd, "\n");
    if (i == lost) mpdu[mpdu.size()-1] ^= 8'hFF;
    push_subframe(psdu, mpdu, 1'b0);
  end
  push_eof_padding(psdu, psdu_padded(rate, psdu.size()));
  $fclose(fd);
  rx_exchange(rate, psdu, response_due);
  fd = $fopen({out_dir, "/setup_sent.txt"}, "a");
  $fwrite(fd, "PPDU %0d %0d\n", u_phy.last_rxend_cycle, u_phy.psdus_sent);
  $fclose(fd);
endtask

task automatic setup_entry(input int unsigned station, input logic [3:0] tid,
                           input logic [11:0] ssn, input bit valid);
  int fd;
  if (valid) begin
    rx_session_setup(0, station, tid, ssn, 16'd0);
  end else begin
    rx_sess_entry_t entry;
    entry = '0;
    entry.station = STA_W'(station);
    entry.tid = tid;
    entry.win_size = 7'd64;
    host_api::table_write(TBL_RX_SESS, 0, 128'(entry));
  end
  fd = $fopen({out_dir, "/setup_sent.txt"}, "a");
  $fwrite(fd, "SETUP %0d %0d %0d %0d %0d\n", cycle, station, tid, ssn, valid);
  $fclose(fd);
endtask

// MPDUs of station 1 held behind a hole while the entry is torn down and set up for station 2
task automatic test_rx_setup_other_sta();
  int unsigned sns[$];
  rx_cpl_t cpl;
  int unsigned count;
  watchdog_cycles = 3000000;
  apply_reset($urandom_range(40, 8));
  clear_file("setup_sent.txt");
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, vht_rate(7, 2, BW_40, 1'b1, 1'b1), MAX_MPDU_11454, 1'b0);
  station_setup(2, SETUP_STATION2_ADDR, vht_rate(7, 2, BW_40, 1'b1, 1'b1), MAX_MPDU_11454, 1'b0);
  rx_rings_setup(6, 64);
  u_phy.peer_answers = 1'b0;
  write_info($sformatf("rx_setup_other_sta mac %h peer %h station2 %h", u_phy.mac_addr,
                       u_phy.peer_addr, SETUP_STATION2_ADDR));

  // Station 1, TID 6: SN 1 lost, so SNs 2 to 7 are held, and SNs 8 to 11 drain slowly
  setup_entry(1, RX_TID, 12'd0, 1'b1);
  progress("station 1 sends SNs 0 to 7, SN 1 lost");
  sns = '{0, 1, 2, 3, 4, 5, 6, 7};
  setup_send(u_phy.peer_addr, RX_TID, sns, 1, 1'b1);
  repeat (20000) @(posedge clk);
  progress("station 1 sends SNs 8 to 11 while host writes are slow");
  u_mem.ready_percent = 2;
  sns = '{8, 9, 10, 11};
  setup_send(u_phy.peer_addr, RX_TID, sns, 99, 1'b1);

  // Tear the entry down and give it to station 2 on another TID, drain results still in flight
  progress("session entry torn down and set up for station 2, TID 3");
  setup_entry(1, RX_TID, 12'd0, 1'b0);
  setup_entry(2, SETUP_TID2, SETUP_SSN2, 1'b1);
  u_mem.ready_percent = 80;
  progress("station 2 sends SNs 100 to 105");
  sns = '{100, 101, 102, 103, 104, 105};
  setup_send(SETUP_STATION2_ADDR, SETUP_TID2, sns, 99, 1'b1);
  sns = '{106, 107};
  setup_send(SETUP_STATION2_ADDR, SETUP_TID2, sns, 99, 1'b1);

  // Every good MPDU comes back once: 11 of station 1 and 8 of station 2
  wait_completions(RX_CPL_BASE, 19, 600000, "receive completions", 200000);
  repeat (20000) @(posedge clk);
  count = 0;
  for (int i = 0; i < 24; i++) begin
    cpl = peek128(RX_CPL_BASE + 16 * i);
    if (!cpl.phase) break;
    count++;
    progress($sformatf("completion %0d: station %0d TID %0d SN %0d status %0d", i, cpl.station,
                       cpl.tid, cpl.sn, cpl.status));
  end
  crypto_dump_rx(count);
endtask
