// Per-station octet count of MPDUs resized by a key write

localparam logic [15:0] REKEY_REG_CNT_STA_TX_OCTETS = 16'h2004;
localparam int unsigned REKEY_MSDU_LEN = 300;
localparam int unsigned REKEY_LATE_CYC = 150 * CYC_PER_US;

// Two of three MSDUs late under CCMP-128, then sent under GCMP-256 after a slot write
task automatic test_cnt_tx_octets_rekey();
  localparam logic [11:0] SSN = 12'd40;
  phy_rate_t rate;
  keys_slot_t entry;
  logic [31:0] octets;
  int fd;
  rate = vht_rate(7, 1, BW_80, 1'b0, 1'b0);
  watchdog_cycles = 3000000;
  apply_reset($urandom_range(40, 8));
  crypto_clear_files();
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_RETRY_LIMIT, 32'h0000_0F07);
  station_setup(0, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  tx_session_setup(0, 0, TX_TID, SSN);
  ring_setup(4, TX_RING_BASE, 6);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 6);
  u_phy.peer_open_session(TX_TID, SSN);
  crypto_key_write(0, CRYPTO_CCMP, 48'd100, 1'b1, entry);
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "w");
  $fwrite(fd, "INFO mac %h peer %h tid %0d ssn %0d rate %h\n", u_phy.mac_addr, u_phy.peer_addr,
          TX_TID, SSN, rate);
  for (int i = 0; i < 3; i++) begin
    tx_desc_t desc;
    desc = make_desc(0, TX_TID, TX_BUF_BASE + AXI_ADDR_W'(i) * 'h1000, REKEY_MSDU_LEN,
                     32'hCC00_0000 + 32'(i), 1'b0);
    write_desc(TX_RING_BASE, 6, i, desc);
    $fwrite(fd, "MSDU %0d %0d %h\n", i, REKEY_MSDU_LEN, desc.cookie);
  end
  $fclose(fd);

  // Hold the buffer reads of the second and third MSDUs past the first PPDU
  u_mem.slow_lo = TX_BUF_BASE + 'h1000;
  u_mem.slow_hi = TX_BUF_BASE + 'h2FFF;
  u_mem.slow_latency = REKEY_LATE_CYC;
  progress("three MSDUs of 300 octets under CCMP-128, the last two late");
  reg_write(ring_host_reg(4), 32'd3);
  wait_psdus(1, 400000, "first A-MPDU");
  crypto_key_write(0, CRYPTO_GCMP, 48'd500, 1'b1, entry);
  u_mem.slow_lo = '1;
  u_mem.slow_hi = '0;
  progress("slot 0 written with GCMP-256 after the first A-MPDU");
  wait_completions(TX_CPL_BASE, 3, 2000000, "transmit completions", 600000);
  repeat (2000) @(posedge clk);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 16 * 16);
  reg_read(REKEY_REG_CNT_STA_TX_OCTETS, octets);
  write_info($sformatf("rekey station 0 ssn %0d tx_octets %0d", SSN, octets));
  progress($sformatf("CNT_STA_TX_OCTETS of station 0 reads %0d after %0d PSDUs", octets,
                     u_phy.psdus_sent));
endtask
