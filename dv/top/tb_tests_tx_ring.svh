// Category ring burst tests

localparam int unsigned RING_BURST_FRAMES = 8;
localparam int unsigned RING_BURST_SIZE_EXP = 4;
localparam logic [AXI_ADDR_W-1:0] RING_BURST_BE_BASE = TX_RING_BASE + 'h1000;

// Eight management frames on AC_VO and eight data frames on AC_BE, each ring rung once
task automatic test_tx_ring_burst();
  phy_rate_t rate;
  int fd;
  int unsigned vo_next;
  int unsigned be_next;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  ring_setup(AC_VO, TX_RING_BASE, RING_BURST_SIZE_EXP);
  ring_setup(AC_BE, RING_BURST_BE_BASE, RING_BURST_SIZE_EXP);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 5);

  // Fill both rings and log every frame for the checker
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "w");
  $fwrite(fd, "INFO mac %h peer %h rate %h\n", u_phy.mac_addr, u_phy.peer_addr, rate);
  for (int i = 0; i < 2 * RING_BURST_FRAMES; i++) begin
    tx_desc_t desc;
    int unsigned len;
    bit management;
    management = (i < RING_BURST_FRAMES);
    len = $urandom_range(600, 40);
    desc = make_desc(1, 4'd0, TX_BUF_BASE + AXI_ADDR_W'(i) * 'h1000, len,
                     (management ? 32'hAA03_0000 : 32'hBB01_0000) + 32'(i % RING_BURST_FRAMES),
                     1'b0);
    if (management) begin
      desc.kind = KIND_MGMT;
      desc.mgmt_subtype = 4'd1;
      write_desc(TX_RING_BASE, RING_BURST_SIZE_EXP, i, desc);
    end else begin
      desc.kind = KIND_DATA;
      write_desc(RING_BURST_BE_BASE, RING_BURST_SIZE_EXP, i - RING_BURST_FRAMES, desc);
    end
    $fwrite(fd, "MSDU %0d %0d %h ", i, len, desc.cookie);
    for (int k = 0; k < len; k++) $fwrite(fd, "%02h", u_mem.peek_byte(desc.buf_addr + k));
    $fwrite(fd, "\n");
  end
  $fclose(fd);

  // One doorbell per ring for all of its frames
  progress("ring AC_VO and AC_BE once each for eight frames");
  reg_write(ring_host_reg(AC_VO), 32'(RING_BURST_FRAMES));
  reg_write(ring_host_reg(AC_BE), 32'(RING_BURST_FRAMES));
  wait_completions(TX_CPL_BASE, 2 * RING_BURST_FRAMES, 2000000, "category ring completions", 200000);
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));

  // Check status and ring order of the completions written
  vo_next = 0;
  be_next = 0;
  for (int i = 0; i < 2 * RING_BURST_FRAMES; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    if (!cpl.phase) break;
    expect_equal($sformatf("completion %0d status", i), cpl.status, TXS_OK);
    if (cpl.ring == 9'(AC_VO)) begin
      expect_equal($sformatf("completion %0d cookie on AC_VO", i), cpl.cookie,
                   32'hAA03_0000 + vo_next);
      vo_next++;
    end else begin
      expect_equal($sformatf("completion %0d ring", i), cpl.ring, 9'(AC_BE));
      expect_equal($sformatf("completion %0d cookie on AC_BE", i), cpl.cookie,
                   32'hBB01_0000 + be_next);
      be_next++;
    end
  end
  dump_region("tx_cpl.txt", TX_CPL_BASE, 2 * RING_BURST_FRAMES * 16);
endtask

localparam int unsigned DROP_FULL_CPL_EXP = 3;
localparam int unsigned DROP_FULL_CPL_SLOTS = 1 << DROP_FULL_CPL_EXP;
localparam int unsigned DROP_FULL_RING_EXP = 4;
localparam int unsigned DROP_FULL_CHAIN = 6;

function automatic logic [AXI_ADDR_W-1:0] drop_full_ring_base(input int unsigned ring);
  return TX_RING_BASE + AXI_ADDR_W'(ring) * 'h1000;
endfunction

function automatic logic [AXI_ADDR_W-1:0] drop_full_buffer(input int unsigned ring,
                                                           input int unsigned slot);
  return TX_BUF_BASE + AXI_ADDR_W'(ring * 16 + slot) * 'h1000;
endfunction

// A ring frame planned behind a too-long drop while completions wait for a full ring
task automatic test_tx_ring_drop_full();
  phy_rate_t rate;
  tx_desc_t desc;
  int unsigned sent;
  int unsigned seen;
  longint deadline;
  tx_cpl_t cpl;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 4000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  ring_setup(AC_VO, drop_full_ring_base(AC_VO), DROP_FULL_RING_EXP);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, DROP_FULL_CPL_EXP);

  // Fill the completion ring from AC_VO and leave it unconsumed
  progress($sformatf("fill the %0d-entry completion ring from AC_VO", DROP_FULL_CPL_SLOTS));
  for (int i = 0; i < DROP_FULL_CPL_SLOTS; i++) begin
    desc = make_desc(1, 4'd6, drop_full_buffer(AC_VO, i), 200 + 8 * i, 32'hD300_0000 + 32'(i),
                     1'b0);
    write_desc(drop_full_ring_base(AC_VO), DROP_FULL_RING_EXP, i, desc);
  end
  reg_write(ring_host_reg(AC_VO), 32'(DROP_FULL_CPL_SLOTS));
  wait_completions(TX_CPL_BASE, DROP_FULL_CPL_SLOTS, 2000000, "completions filling the ring");

  // A six-descriptor MSDU past the 11,454-octet ring limit, then a frame, behind one doorbell
  progress("AC_VO: a chain too long for any MPDU, then a frame, one doorbell");
  for (int k = 0; k < DROP_FULL_CHAIN; k++) begin
    desc = make_desc(1, 4'd6, drop_full_buffer(AC_VO, 8 + k), 2000, 32'hD300_0008, 1'b0);
    desc.first = (k == 0);
    desc.last = (k == DROP_FULL_CHAIN - 1);
    write_desc(drop_full_ring_base(AC_VO), DROP_FULL_RING_EXP, 8 + k, desc);
  end
  desc = make_desc(1, 4'd6, drop_full_buffer(AC_VO, 8 + DROP_FULL_CHAIN), 300, 32'hD300_000E,
                   1'b0);
  write_desc(drop_full_ring_base(AC_VO), DROP_FULL_RING_EXP, 8 + DROP_FULL_CHAIN, desc);
  sent = u_phy.psdus_sent;
  reg_write(ring_host_reg(AC_VO), 32'(9 + DROP_FULL_CHAIN));
  repeat (400 * CYC_PER_US) @(posedge clk);
  expect_equal("PSDUs sent while the completion ring is full", u_phy.psdus_sent, sent);

  // Consume the ring. The drop's and the frame's completions land from slot 0 with phase 0.
  progress("host consumes the completion ring");
  reg_write(ring_host_reg(TABLE_RING_TX_CPL), 32'(DROP_FULL_CPL_SLOTS));
  seen = 0;
  deadline = cycle + 2000000;
  while (seen < 2 && cycle < deadline) begin
    cpl = peek128(TX_CPL_BASE + 16 * seen);
    if (!cpl.phase) seen++;
    else repeat (64) @(posedge clk);
  end
  expect_equal("completions after the ring was consumed", seen, 2);
  dump_region("tx_cpl.txt", TX_CPL_BASE, DROP_FULL_CPL_SLOTS * 16);

  // The drop and the frame behind it complete in ring order, the frame acknowledged
  seen = 0;
  for (int i = 0; i < 2; i++) begin
    cpl = peek128(TX_CPL_BASE + 16 * i);
    if (cpl.ring != 9'(AC_VO)) continue;
    if (seen == 0) begin
      expect_equal("drop cookie", cpl.cookie, 32'hD300_0008);
      expect_equal("drop status", cpl.status, TXS_TOO_LONG);
      expect_equal("drop descriptors", cpl.msdus, 16'(DROP_FULL_CHAIN));
    end else begin
      expect_equal("frame cookie", cpl.cookie, 32'hD300_000E);
      expect_equal("frame status", cpl.status, TXS_OK);
    end
    seen++;
  end
  expect_equal("AC_VO completions after the ring was consumed", seen, 2);
  if (u_phy.psdus_sent != sent + 1)
    fail($sformatf("%0d PSDUs after the drop, want 1", u_phy.psdus_sent - sent));
endtask
