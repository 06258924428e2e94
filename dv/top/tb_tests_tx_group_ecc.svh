// Transmit scoreboard tests

// Group frame with an uncorrectable staging word, then one sent whole
task automatic test_tx_group_ecc();
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  ring_setup(AC_BE, TX_RING_BASE, 4);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 4);
  for (int i = 0; i < 2; i++) begin
    tx_desc_t desc;
    desc = make_desc(1, 4'd0, TX_BUF_BASE + AXI_ADDR_W'(i) * 'h1000, 200 + 100 * i,
                     32'hBB00_0000 + i, 1'b0);
    desc.group = 1'b1;
    desc.da = 48'hFF_FF_FF_FF_FF_FF;
    write_desc(TX_RING_BASE, 4, i, desc);
  end
  reg_write(HOST_REG_ECC_SCRUB, 32'd0);

  progress("two-bit error planted in the first transmit staging write, under a group frame");
  reg_write(HOST_REG_ECC_INJECT, 32'h2);
  reg_write(ring_host_reg(AC_BE), 32'd1);
  wait_completions(TX_CPL_BASE, 1, 400000, "first group completion");
  progress("second group frame, sent whole");
  reg_write(ring_host_reg(AC_BE), 32'd2);
  wait_completions(TX_CPL_BASE, 2, 400000, "second group completion");

  for (int i = 0; i < 2; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    expect_equal($sformatf("group completion %0d status", i), cpl.status,
                 (i == 0) ? TXS_ECC : TXS_GROUP_SENT);
    expect_equal($sformatf("group completion %0d cookie", i), cpl.cookie, 32'hBB00_0000 + i);
    expect_equal($sformatf("group completion %0d retries", i), cpl.retries, 4'd0);
  end
  expect_equal("group PSDUs sent", u_phy.psdus_sent, 2);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 2 * 16);
endtask

// Group frames whose buffer reads fail: the first read of slot 0 and every read of slot 1. Slot
// 3, where there is one, is a unicast frame read in one burst with slot 2.
localparam int unsigned EMPTY_FRAMES = 3;
localparam int unsigned EMPTY_LEN = 200;
localparam logic [AXI_ADDR_W-1:0] EMPTY_RING_BASE = TX_RING_BASE + 'h6000;

function automatic logic [AXI_ADDR_W-1:0] empty_buffer(input int unsigned ring,
                                                      input int unsigned slot);
  return TX_BUF_BASE + AXI_ADDR_W'(ring * 1024 + slot) * 'h1000;
endfunction

// Queue the frames of one ring and log them for the check
task automatic empty_queue(input int unsigned ring, input int unsigned station,
                           input int unsigned frames);
  int fd;
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "a");
  for (int i = 0; i < frames; i++) begin
    tx_desc_t desc;
    // Take a TID of the ring's category, and a cookie whose low octet, which seeds the buffer
    // contents, differs between the rings
    desc = make_desc(station, (ring == AC_VO) ? 4'd6 : 4'd0, empty_buffer(ring, i), EMPTY_LEN,
                     32'hE000_0000 + 32'(ring << 4) + 32'(i), 1'b0);
    if (i < EMPTY_FRAMES) begin
      desc.group = 1'b1;
      desc.da = 48'hFF_FF_FF_FF_FF_FF;
    end
    write_desc(EMPTY_RING_BASE + AXI_ADDR_W'(ring) * 'h400, 4, i, desc);
    $fwrite(fd, "MSDU %0d %0d %h ", i, EMPTY_LEN, desc.cookie);
    for (int k = 0; k < EMPTY_LEN; k++) $fwrite(fd, "%02h", u_mem.peek_byte(desc.buf_addr + k));
    $fwrite(fd, " %0d %0d %0d\n", ring, station, desc.tid);
  end
  $fclose(fd);
endtask

// Send one ring's frames with the read errors in place, and wait for their completions
task automatic empty_run(input int unsigned ring, input int unsigned frames,
                         input int unsigned done_before);
  logic [AXI_ADDR_W-1:0] once;
  logic [AXI_ADDR_W-1:0] always_bad;
  longint start;
  once = empty_buffer(ring, 0);
  always_bad = empty_buffer(ring, 1);
  u_mem.add_read_error(once, once + EMPTY_LEN - 1, AXI_RESP_SLVERR);
  u_mem.add_read_error(always_bad, always_bad + EMPTY_LEN - 1, AXI_RESP_SLVERR);
  progress($sformatf("ring %0d: the first read of slot 0 and every read of slot 1 fail", ring));
  reg_write(ring_host_reg(ring), 32'(frames));

  // Let slot 0 read correctly once the first beat of its first read has failed
  start = cycle;
  while (u_mem.error_bursts_at(once) == 0 && cycle - start < 400000) @(posedge clk);
  if (u_mem.error_bursts_at(once) == 0) fail($sformatf("ring %0d: slot 0 was not read", ring));
  u_mem.clear_read_errors();
  u_mem.add_read_error(always_bad, always_bad + EMPTY_LEN - 1, AXI_RESP_SLVERR);
  progress($sformatf("ring %0d: slot 0 reads correctly from now on", ring));
  wait_completions(TX_CPL_BASE, done_before + frames, 1000000,
                   $sformatf("ring %0d completions", ring), 400000);
  repeat (100 * CYC_PER_US) @(posedge clk);
  u_mem.clear_read_errors();
  write_info($sformatf("ring%0d_once_reads %0d ring%0d_always_reads %0d", ring,
                       u_mem.error_bursts_at(once), ring, u_mem.error_bursts_at(always_bad)));
endtask

// Group frames sent empty on a VHT ring (AC_VO), with a unicast frame behind them, and not
// started on a non-HT ring (AC_BE)
task automatic test_tx_group_empty();
  localparam logic [15:0] CNT_LATE_START = 16'h052C;
  logic [31:0] late_starts;
  int fd;
  watchdog_cycles = 4000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_RETRY_LIMIT, 32'h0000_0303);
  station_setup(1, u_phy.peer_addr, vht_rate(7, 2, BW_40, 1'b1, 1'b1), MAX_MPDU_11454, 1'b0);
  station_setup(2, 48'h77_00_00_00_00_02, nonht_rate(4'd4), MAX_MPDU_3895, 1'b0);
  ring_setup(AC_VO, EMPTY_RING_BASE + 'hC00, 4);
  ring_setup(AC_BE, EMPTY_RING_BASE + 'h400, 4);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 4);
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "w");
  $fclose(fd);
  write_info("tx_group_empty retry_limit 3 vht_ring 3 nonht_ring 1");
  empty_queue(AC_VO, 1, EMPTY_FRAMES + 1);
  empty_queue(AC_BE, 2, EMPTY_FRAMES);

  empty_run(AC_VO, EMPTY_FRAMES + 1, 0);
  empty_run(AC_BE, EMPTY_FRAMES, EMPTY_FRAMES + 1);

  reg_read(CNT_LATE_START, late_starts);
  write_info($sformatf("late_starts %0d", late_starts));
  dump_region("tx_cpl.txt", TX_CPL_BASE, (2 * EMPTY_FRAMES + 1) * 16);
  progress($sformatf("%0d PSDUs sent, CNT_LATE_START %0d", u_phy.psdus_sent, late_starts));
endtask
