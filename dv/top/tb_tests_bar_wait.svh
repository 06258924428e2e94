// BlockAckReqs after drops, lifetimes on air and the BlockAckReq wait

localparam logic [15:0] WAIT_REG_BAR_TIMEOUT = 16'h012C;
localparam logic [15:0] WAIT_REG_CNT_RETRY = 16'h0514;

// A buffer read that fails on every attempt, with five good MSDUs behind it
task automatic test_tx_bar_after_drop();
  localparam int unsigned MSDUS = 6;
  localparam logic [3:0] TID = 4'd0;
  localparam logic [11:0] SSN = 12'd40;
  localparam int unsigned TXOP_US = 3000;
  logic [AXI_ADDR_W-1:0] failed_buf;
  phy_rate_t rate;
  rate = vht_rate(7, 1, BW_80, 1'b0, 1'b0);
  watchdog_cycles = 2000000;
  setup_session_run("tx_bar_after_drop", rate, 32'h0000_0101, TID, SSN, 16, 16'd0);
  reg_write(REG_MAX_MPDUS, 32'd3);
  reg_write(REG_EDCA_BE, 32'(TXOP_US << 16) | 32'h0000_0A43);
  queue_logged(4, TX_RING_BASE, SETUP_RING_EXP, 1, TID, KIND_QOS_DATA, 0, MSDUS, 200,
               32'hC400_0000);

  // Answer every buffer read of the first MSDU with SLVERR
  failed_buf = TX_BUF_BASE + AXI_ADDR_W'(4 * 1024) * 'h1000;
  u_mem.add_read_error(failed_buf, failed_buf + 'hFFF, AXI_RESP_SLVERR);
  progress("six MSDUs of 200 octets from SSN 40, every buffer read of SN 40 answered SLVERR");
  reg_write(ring_host_reg(4), 32'(MSDUS));
  wait_completions(TX_CPL_BASE, MSDUS, 1000000, "completions", 600000);

  // Give the BlockAckReq past the drop its time
  progress("every MSDU completed, watch for the BlockAckReq past SN 40");
  repeat (SETUP_WATCH_CYC) @(posedge clk);
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));
  write_info($sformatf("msdus %0d failed_index 0 bursts %0d", MSDUS,
                       u_mem.error_bursts_at(failed_buf)));
  dump_region("tx_cpl.txt", TX_CPL_BASE, 2 * MSDUS * 16);
endtask

// Lifetimes that end while their A-MPDU is on air
task automatic test_tx_life_on_air();
  localparam int unsigned MSDUS = 6;
  localparam logic [3:0] TID = 4'd6;
  localparam logic [11:0] SSN = 12'd268;
  localparam logic [15:0] LIFETIME_US = 16'd112;
  int unsigned lengths[MSDUS];
  phy_rate_t rate;
  lengths = '{178, 170, 1402, 916, 40, 1402};
  rate = vht_rate(3, 2, BW_80, 1'b1, 1'b1);
  watchdog_cycles = 2000000;
  setup_session_run("tx_life_on_air", rate, 32'h0000_0407, TID, SSN, 16, LIFETIME_US);
  write_info($sformatf("lifetime_us %0d", LIFETIME_US));
  for (int i = 0; i < MSDUS; i++) begin
    queue_logged(4, TX_RING_BASE, SETUP_RING_EXP, 1, TID, KIND_QOS_DATA, i, 1, lengths[i],
                 32'hC600_0000);
  end
  read_watch_base = TX_RING_BASE;
  read_watch_slots = MSDUS;
  read_first_cycle.delete();
  read_watch_on = 1'b1;
  progress("six MSDUs from SSN 268 on TID 6 with a lifetime of 112 us, one doorbell");
  reg_write(ring_host_reg(4), 32'(MSDUS));
  wait_completions(TX_CPL_BASE, MSDUS, 1000000, "completions", 600000);
  repeat (300 * CYC_PER_US) @(posedge clk);
  read_watch_on = 1'b0;
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));
  dump_first_reads("desc_reads.txt");
  dump_region("tx_cpl.txt", TX_CPL_BASE, 2 * MSDUS * 16);
endtask

// A-MPDUs whose block ack comes later than BAR_TIMEOUT after their last MPDU
task automatic test_tx_bar_sweep_wait();
  localparam int unsigned MSDUS = 12;
  localparam int unsigned PER_PPDU = 4;
  localparam logic [3:0] TID = 4'd0;
  localparam logic [11:0] SSN = 12'd2584;
  localparam int unsigned BAR_TIMEOUT_US = 60;
  localparam int unsigned DROP_SN = 2589;
  phy_rate_t rate;
  logic [31:0] cnt_retry;
  rate = vht_rate(1, 4, BW_80, 1'b0, 1'b0);
  watchdog_cycles = 3000000;
  setup_session_run("tx_bar_sweep_wait", rate, 32'h0000_0301, TID, SSN, 64, 16'd0);
  reg_write(REG_MAX_MPDUS, 32'(PER_PPDU));
  reg_write(WAIT_REG_BAR_TIMEOUT, 32'(BAR_TIMEOUT_US));
  queue_logged(4, TX_RING_BASE, SETUP_RING_EXP, 1, TID, KIND_QOS_DATA, 0, MSDUS, 1500,
               32'hC700_0000);
  u_phy.peer_drop_sns = '{DROP_SN};
  reg_read(WAIT_REG_CNT_RETRY, cnt_retry);
  progress($sformatf("12 MSDUs of 1,500 octets from SSN 2584 at VHT MCS 1, BAR_TIMEOUT %0d us, %s",
                     BAR_TIMEOUT_US, "SN 2589 lost once"));
  reg_write(ring_host_reg(4), 32'(MSDUS));
  wait_completions(TX_CPL_BASE, MSDUS, 2000000, "completions", 800000);
  repeat (300 * CYC_PER_US) @(posedge clk);
  reg_read(WAIT_REG_CNT_RETRY, cnt_retry);
  progress($sformatf("CNT_RETRY %0d, %0d PSDUs sent, %0d responses", cnt_retry,
                     u_phy.psdus_sent, u_phy.responses_sent));
  write_info($sformatf("cnt_retry %0d msdus %0d dropped_once %0d bar_timeout_us %0d", cnt_retry,
                       MSDUS, DROP_SN, BAR_TIMEOUT_US));
  dump_region("tx_cpl.txt", TX_CPL_BASE, 2 * MSDUS * 16);
endtask
