// Late response starts

localparam int unsigned LATE_GAP_CYC = 32;
localparam logic [15:0] LATE_REG_CNT_LATE_START = 16'h052C;

// The peer starts a second A-MPDU inside the SIFS of the block ack it is owed
task automatic test_rx_late_start();
  phy_rate_t rate;
  octets_t first_psdu;
  octets_t second_psdu;
  octets_t mpdus[$];
  longint first_end;
  longint second_start;
  longint second_end;
  int unsigned sent_before;
  logic [31:0] late_count;
  axi_resp_e resp;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 1500000;
  rx_setup(64, 6, 12'd0);
  write_info($sformatf("rx_late_start mac %h peer %h ssn 0 gap %0d", u_phy.mac_addr,
                       u_phy.peer_addr, LATE_GAP_CYC));
  build_rx_ampdu(rate, 8, 12'd0, 200, 400, first_psdu, mpdus);
  build_rx_ampdu(rate, 8, 12'd8, 200, 400, second_psdu, mpdus);

  // Send the first A-MPDU, then the second one shortly after its receive end
  progress("A-MPDU of SNs 0 to 7, then SNs 8 to 15 starting 32 cycles after its end");
  sent_before = u_phy.psdus_sent;
  u_phy.send_ppdu(rate, first_psdu);
  first_end = u_phy.last_rxend_cycle;
  repeat (LATE_GAP_CYC - 2) @(posedge clk);
  fork
    u_phy.send_ppdu(rate, second_psdu);
  join_none
  wait (u_phy.rx_active);
  second_start = cycle;
  progress($sformatf("second PPDU on air %0d cycles after the first receive end",
                     second_start - first_end));
  wait (!u_phy.rx_active);
  second_end = u_phy.last_rxend_cycle;
  write_info($sformatf("first_end %0d second_start %0d second_end %0d", first_end, second_start,
                       second_end));

  // Expect one block ack, for both A-MPDUs, in time for the second
  wait_psdus(sent_before + 1, 20000, "block ack after the second A-MPDU");
  if (u_phy.psdus_sent > sent_before) begin
    progress($sformatf("block ack TXSTART %0d cycles after the second receive end",
                       u_phy.last_txreq_rise - second_end));
  end
  wait_completions(RX_CPL_BASE, 16, 400000, "receive completions");
  repeat (20000) @(posedge clk);
  dump_region("rx_cpl.txt", RX_CPL_BASE, 16 * 16);

  // Read the count of withdrawn starts
  reg_read_resp(LATE_REG_CNT_LATE_START, late_count, resp);
  progress($sformatf("CNT_LATE_START reads %0d (%s)", late_count, resp.name()));
  write_info($sformatf("late_start_count %0d late_start_resp %0d", late_count, resp));
endtask
