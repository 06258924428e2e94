// Deficit round robin between two stations

localparam logic [15:0] DRR_REG_QUANTUM = 16'h0138;
localparam logic [47:0] DRR_PEER2_ADDR = 48'h03_00_00_00_11_02;
localparam logic [3:0] DRR_TID = 4'd0;
localparam logic [AXI_ADDR_W-1:0] DRR_RING_B = TX_RING_BASE + 'h8000;
localparam int unsigned DRR_QUANTUM_US = 300;

// Two stations share AC_BE through one TID each, with PPDUs of different lengths, and each gets
// the same air time per round
task automatic test_tx_drr_two();
  localparam int unsigned MSDUS_A = 32;
  localparam int unsigned MSDUS_B = 80;
  localparam int unsigned LEN_A = 1500;
  localparam int unsigned LEN_B = 300;
  phy_rate_t rate;
  int fd;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 8000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_MAX_MPDUS, 32'd4);
  reg_write(DRR_REG_QUANTUM, 32'(DRR_QUANTUM_US));

  // Station 1 on session 0 and ring 4, station 2 on session 1 and ring 5
  u_phy.peer2_addr = DRR_PEER2_ADDR;
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_3895, 1'b0);
  station_setup(2, DRR_PEER2_ADDR, rate, MAX_MPDU_3895, 1'b0);
  tx_session_setup(0, 1, DRR_TID, 12'd0);
  tx_session_setup(1, 2, DRR_TID, 12'd0);
  ring_setup(4, TX_RING_BASE, 7);
  ring_setup(5, DRR_RING_B, 7);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 8);
  u_phy.peer_open_session(DRR_TID, 12'd0);
  u_phy.peer2_open_session(DRR_TID, 12'd0);
  for (int i = 0; i < MSDUS_A; i++) begin
    tx_desc_t desc;
    desc = make_desc(1, DRR_TID, TX_BUF_BASE + AXI_ADDR_W'(i) * 'h800, LEN_A, 32'hA0_0000 + i,
                     1'b0);
    write_desc(TX_RING_BASE, 7, i, desc);
  end
  for (int i = 0; i < MSDUS_B; i++) begin
    tx_desc_t desc;
    desc = make_desc(2, DRR_TID, TX_BUF_BASE + AXI_ADDR_W'(128 + i) * 'h800, LEN_B,
                     32'hB0_0000 + i, 1'b0);
    write_desc(DRR_RING_B, 7, i, desc);
  end
  fd = $fopen({out_dir, "/drr_two.txt"}, "w");
  $fwrite(fd, "quantum_us %0d\npeer %h\npeer2 %h\nmsdus %0d %0d\n", DRR_QUANTUM_US,
          u_phy.peer_addr, DRR_PEER2_ADDR, MSDUS_A, MSDUS_B);
  $fclose(fd);

  // Ring station 1 first, so that it leads the list
  progress($sformatf("%0d MSDUs of %0d octets to station 1, %0d of %0d to station 2, quantum %0d us",
                     MSDUS_A, LEN_A, MSDUS_B, LEN_B, DRR_QUANTUM_US));
  reg_write(ring_host_reg(4), 32'(MSDUS_A));
  reg_write(ring_host_reg(5), 32'(MSDUS_B));
  wait_completions(TX_CPL_BASE, MSDUS_A + MSDUS_B, 7000000, "completions of both stations");
  for (int i = 0; i < MSDUS_A + MSDUS_B; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    expect_equal($sformatf("completion %0d status", i), cpl.status, TXS_OK);
  end
  dump_region("tx_cpl.txt", TX_CPL_BASE, (MSDUS_A + MSDUS_B) * 16);
endtask
