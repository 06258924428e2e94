// Exchanges longer than the TXOP limit on one category

localparam logic [15:0] TXOP_REG_EDCA_BK = 16'h0140;
localparam logic [15:0] TXOP_LIMIT_US = 16'd91;
localparam logic [47:0] TXOP_PEER2_ADDR = 48'h03_00_00_00_11_02;
localparam logic [3:0] TXOP_TID = 4'd6;

// Two ring frames at 6 Mb/s and three session MSDUs at VHT-MCS 0 on AC_VO, each alone
// longer than the TXOP
task automatic test_tx_txop_used();
  localparam int unsigned RING_FRAMES = 2;
  localparam int unsigned SESSION_MSDUS = 3;
  localparam logic [11:0] SSN = 12'd900;
  logic [AXI_ADDR_W-1:0] session_base;
  logic [31:0] edca;
  int fd;
  session_base = TX_RING_BASE + 'h1_0000;
  watchdog_cycles = 2000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  for (int ac = 0; ac < 4; ac++) begin
    reg_read(TXOP_REG_EDCA_BK + 16'(4 * ac), edca);
    reg_write(TXOP_REG_EDCA_BK + 16'(4 * ac), {TXOP_LIMIT_US, edca[15:0]});
  end
  station_setup(1, u_phy.peer_addr, vht_rate(0, 1, BW_20, 1'b0, 1'b0), MAX_MPDU_3895, 1'b0);
  station_setup(2, TXOP_PEER2_ADDR, nonht_rate(4'd0), MAX_MPDU_3895, 1'b0);
  u_phy.peer2_addr = TXOP_PEER2_ADDR;
  tx_session_setup(0, 1, TXOP_TID, SSN);
  u_phy.peer_open_session(TXOP_TID, SSN);
  ring_setup(AC_VO, TX_RING_BASE, 4);
  ring_setup(4, session_base, 4);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 4);
  write_info($sformatf("txop txop_us %0d basic_rates %0d ring_frames %0d session_msdus %0d",
                       TXOP_LIMIT_US, 8'h15, RING_FRAMES, SESSION_MSDUS));

  fd = $fopen({out_dir, "/tx_msdus.txt"}, "w");
  for (int i = 0; i < RING_FRAMES + SESSION_MSDUS; i++) begin
    tx_desc_t desc;
    bit ring_frame;
    int unsigned len;
    ring_frame = i < RING_FRAMES;
    len = $urandom_range(120, 60);
    desc = make_desc(ring_frame ? 2 : 1, TXOP_TID, TX_BUF_BASE + AXI_ADDR_W'(i) * 'h1000, len,
                     32'hE600_0000 + 32'(i), 1'b0);
    if (ring_frame) begin
      desc.da = TXOP_PEER2_ADDR;
      write_desc(TX_RING_BASE, 4, i, desc);
    end else begin
      write_desc(session_base, 4, i - RING_FRAMES, desc);
    end
    $fwrite(fd, "MSDU %0d %0d %h\n", i, len, desc.cookie);
  end
  $fclose(fd);
  progress($sformatf("TXOP limit %0d us: two frames at 6 Mb/s on AC_VO, three session MSDUs at VHT-MCS 0",
                     TXOP_LIMIT_US));
  reg_write(ring_host_reg(AC_VO), 32'(RING_FRAMES));
  reg_write(ring_host_reg(4), 32'(SESSION_MSDUS));
  wait_completions(TX_CPL_BASE, RING_FRAMES + SESSION_MSDUS, 1500000, "transmit completions",
                   600000);
  repeat (2000) @(posedge clk);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 16 * 16);
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));
endtask
