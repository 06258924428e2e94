// Transmit lifetime, Retry bit and retry count tests

localparam logic [3:0] LIFE_TID = 4'd0;
localparam int unsigned LIFE_SIZE_EXP = 6;
localparam int unsigned LIFE_READ_SLACK_CYC = 128;

// First descriptor read of every slot of one watched ring
bit read_watch_on = 1'b0;
logic [AXI_ADDR_W-1:0] read_watch_base;
int unsigned read_watch_slots;
longint read_first_cycle[int unsigned];

always @(posedge clk) begin
  if (read_watch_on && mac_mem_ar_valid && mem_mac_ar_ready && mac_mem_ar.id == '0 &&
      mac_mem_ar.addr >= read_watch_base &&
      mac_mem_ar.addr < read_watch_base + 32 * read_watch_slots) begin
    for (int beat = 0; beat <= int'(mac_mem_ar.len); beat++) begin
      int unsigned slot;
      slot = int'((mac_mem_ar.addr + 16 * beat - read_watch_base) / 32);
      if (slot < read_watch_slots && !read_first_cycle.exists(slot)) read_first_cycle[slot] = cycle;
    end
  end
end

// Write the first read of each watched slot for the checker
function automatic void dump_first_reads(input string name);
  int fd;
  fd = $fopen({out_dir, "/", name}, "w");
  foreach (read_first_cycle[slot]) $fwrite(fd, "READ %0d %0d\n", slot, read_first_cycle[slot]);
  $fclose(fd);
endfunction

// Queue count frames on a ring from slot first and log each body for the checker
task automatic queue_logged(input int unsigned ring, input logic [AXI_ADDR_W-1:0] base,
                            input int unsigned size_exp, input int unsigned station,
                            input logic [3:0] tid, input frame_kind_e kind,
                            input int unsigned first, input int unsigned count,
                            input int unsigned length, input logic [31:0] cookie_base);
  int fd;
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "a");
  for (int i = first; i < first + count; i++) begin
    tx_desc_t desc;
    desc = make_desc(station, tid, TX_BUF_BASE + AXI_ADDR_W'(ring * 1024 + i) * 'h1000, length,
                     cookie_base + 32'(i), 1'b0);
    desc.kind = kind;
    write_desc(base, size_exp, i, desc);
    $fwrite(fd, "MSDU %0d %0d %h ", i, length, desc.cookie);
    for (int k = 0; k < length; k++) $fwrite(fd, "%02h", u_mem.peek_byte(desc.buf_addr + k));
    $fwrite(fd, " %0d %0d %0d\n", ring, station, tid);
  end
  $fclose(fd);
endtask

// Transmit session with a lifetime
task automatic tx_session_lifetime(input int unsigned index, input int unsigned station,
                                   input logic [3:0] tid, input logic [11:0] ssn,
                                   input logic [15:0] lifetime_us);
  tx_sess_entry_t entry;
  entry = '0;
  entry.valid = 1'b1;
  entry.station = STA_W'(station);
  entry.tid = tid;
  entry.win_size = 7'd64;
  entry.ssn = ssn;
  entry.lifetime_us = lifetime_us;
  table_write(TBL_TX_SESS, index, 128'(entry));
endtask

// Reset, one station and one session on ring 4, and an empty MSDU log
task automatic life_setup(input string name, input phy_rate_t rate, input logic [15:0] lifetime_us,
                          input logic [31:0] retry_limit);
  int fd;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_RETRY_LIMIT, retry_limit);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  tx_session_lifetime(0, 1, LIFE_TID, 12'd0, lifetime_us);
  ring_setup(4, TX_RING_BASE, LIFE_SIZE_EXP);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 8);
  u_phy.peer_open_session(LIFE_TID, 12'd0);
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "w");
  $fwrite(fd, "INFO mac %h peer %h tid %0d ssn 0 rate %h\n", u_phy.mac_addr, u_phy.peer_addr,
          LIFE_TID, rate);
  $fclose(fd);
  write_info($sformatf("%s mac %h peer %h tid %0d ssn 0 lifetime_us %0d retry_limit %0d", name,
                       u_phy.mac_addr, u_phy.peer_addr, LIFE_TID, lifetime_us, retry_limit[15:8]));
endtask

// Two SNs lost on every transmission, with a lifetime far shorter than 16 transmissions
task automatic test_tx_lifetime_loss();
  localparam int unsigned MSDUS = 16;
  localparam int unsigned MORE = 4;
  localparam logic [15:0] LIFETIME_US = 16'd1000;
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 4000000;
  life_setup("tx_lifetime_loss", rate, LIFETIME_US, 32'h0000_0F0F);
  u_phy.peer_lose_sns = '{3, 9};
  write_info("lost 3 9");
  queue_logged(4, TX_RING_BASE, LIFE_SIZE_EXP, 1, LIFE_TID, KIND_QOS_DATA, 0, MSDUS + MORE, 600,
               32'hE100_0000);

  // Watch the descriptor reads that start each lifetime
  read_watch_base = TX_RING_BASE;
  read_watch_slots = 1 << LIFE_SIZE_EXP;
  read_first_cycle.delete();
  read_watch_on = 1'b1;

  progress("16 MSDUs with SNs 3 and 9 lost on every transmission, lifetime 1,000 us");
  reg_write(ring_host_reg(4), 32'(MSDUS));
  wait_completions(TX_CPL_BASE, MSDUS, 3000000, "first batch", 1000000);
  progress("four more MSDUs after the drops");
  repeat (200 * CYC_PER_US) @(posedge clk);
  reg_write(ring_host_reg(4), 32'(MSDUS + MORE));
  wait_completions(TX_CPL_BASE, MSDUS + MORE, 1000000, "all completions", 600000);

  // Let the block ack of the last exchange finish
  repeat (300 * CYC_PER_US) @(posedge clk);
  read_watch_on = 1'b0;
  dump_first_reads("desc_reads.txt");
  dump_region("tx_cpl.txt", TX_CPL_BASE, (MSDUS + MORE) * 16);
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));
endtask

// Completions after 0, 1 and 2 losses, and one at a retry limit of 3
task automatic test_tx_retries_field();
  localparam int unsigned MSDUS = 6;
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 3000000;
  life_setup("tx_retries_field", rate, 16'd0, 32'h0000_0303);
  u_phy.peer_drop_sns = '{1, 2, 2, 5};
  u_phy.peer_lose_sns = '{3};
  write_info("drop_once 1 2 2 5 lost 3");
  queue_logged(4, TX_RING_BASE, LIFE_SIZE_EXP, 1, LIFE_TID, KIND_QOS_DATA, 0, MSDUS, 400,
               32'hE600_0000);
  progress("SN 1 and 5 lost once, SN 2 twice, SN 3 always, retry limit 3");
  reg_write(ring_host_reg(4), 32'(MSDUS));
  wait_completions(TX_CPL_BASE, MSDUS, 2000000, "completions", 600000);
  repeat (300 * CYC_PER_US) @(posedge clk);
  dump_region("tx_cpl.txt", TX_CPL_BASE, MSDUS * 16);
  for (int i = 0; i < MSDUS; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    progress($sformatf("completion %0d: SN %0d status %0d retries %0d", i, cpl.sn, cpl.status,
                       cpl.retries));
  end
endtask

// Retry bit after an RTS failure, late host data and peer losses
task automatic test_tx_retry_bit();
  localparam int unsigned FIRST = 24;
  localparam int unsigned SECOND = 40;
  phy_rate_t rate;
  rate = SMALL_BUILD ? vht_rate(9, 2, BW_80, 1'b1, 1'b1) : vht_rate(9, 4, BW_160, 1'b1, 1'b1);
  watchdog_cycles = 5000000;
  life_setup("tx_retry_bit", rate, 16'd0, 32'h0000_0707);
  reg_write(REG_RTS_THRESHOLD, 32'd2000);
  reg_write(REG_MAX_MPDUS, 32'd32);
  queue_logged(4, TX_RING_BASE, LIFE_SIZE_EXP, 1, LIFE_TID, KIND_QOS_DATA, 0, FIRST + SECOND, 1500,
               32'hE700_0000);

  // Two RTS frames unanswered, then SNs lost once each
  progress("first two RTS unanswered, SNs 2, 5 and 17 lost once");
  u_phy.peer_ignore_rts = 2;
  u_phy.peer_drop_sns = '{2, 5, 17};
  reg_write(ring_host_reg(4), 32'(FIRST));
  wait_completions(TX_CPL_BASE, FIRST, 2000000, "first batch", 600000);

  // Slow and uneven host reads, so MPDUs go out late as zero-length delimiters
  progress("host reads answered after 8 to 30,000 cycles");
  u_mem.latency_min = 8;
  u_mem.latency_max = 30000;
  u_phy.peer_drop_sns = '{30, 41};
  reg_write(ring_host_reg(4), 32'(FIRST + SECOND));
  wait_completions(TX_CPL_BASE, FIRST + SECOND, 3000000, "second batch", 1000000);
  u_mem.latency_min = 8;
  u_mem.latency_max = 64;
  repeat (300 * CYC_PER_US) @(posedge clk);
  dump_region("tx_cpl.txt", TX_CPL_BASE, (FIRST + SECOND) * 16);
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));
endtask

// Category ring frames past the ring's lifetime, with frames behind them in ring order
task automatic test_tx_ring_lifetime();
  localparam int unsigned FIRST = 2;
  localparam int unsigned SECOND = 8;
  localparam int unsigned THIRD = 10;
  localparam int unsigned RING_EXP = 4;
  localparam logic [15:0] LIFETIME_US = 16'd1000;
  phy_rate_t rate;
  logic [31:0] raw;
  int fd;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 4000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_RETRY_LIMIT, 32'h0000_0F0F);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  ring_setup(AC_BE, TX_RING_BASE, RING_EXP);
  ring_lifetime_setup(AC_BE, LIFETIME_US);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 8);
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "w");
  $fwrite(fd, "INFO mac %h peer %h tid 0 rate %h\n", u_phy.mac_addr, u_phy.peer_addr, rate);
  $fclose(fd);
  write_info($sformatf("tx_ring_lifetime mac %h peer %h ring %0d lifetime_us %0d retry_limit 15",
                       u_phy.mac_addr, u_phy.peer_addr, AC_BE, LIFETIME_US));

  // Read the lifetime back from its register
  reg_read(REG_RING_LIFETIME + 16'(4 * AC_BE), raw);
  expect_equal("ring lifetime read back", raw[15:0], LIFETIME_US);

  // QoS data without a session, whose SNs count from 0 in ring order
  u_phy.peer_lose_sns = '{1, 7};
  write_info("lost 1 7");
  queue_logged(AC_BE, TX_RING_BASE, RING_EXP, 1, 4'd0, KIND_QOS_DATA, 0, THIRD, 600,
               32'hE800_0000);
  read_watch_base = TX_RING_BASE;
  read_watch_slots = 1 << RING_EXP;
  read_first_cycle.delete();
  read_watch_on = 1'b1;

  // Ring the later frames once the lost one has been planned, so that their lifetimes start
  // only when it has gone
  progress("AC_BE ring lifetime 1,000 us, frames 1 and 7 lost on every transmission");
  reg_write(ring_host_reg(AC_BE), 32'(FIRST));
  wait_completions(TX_CPL_BASE, 1, 1000000, "first frame");
  repeat (50 * CYC_PER_US) @(posedge clk);
  reg_write(ring_host_reg(AC_BE), 32'(SECOND));
  wait_completions(TX_CPL_BASE, SECOND, 3000000, "first two doorbells", 1000000);
  progress("two more frames after the drops");
  reg_write(ring_host_reg(AC_BE), 32'(THIRD));
  wait_completions(TX_CPL_BASE, THIRD, 1000000, "all completions", 600000);

  // Let the ACK of the last frame finish
  repeat (300 * CYC_PER_US) @(posedge clk);
  read_watch_on = 1'b0;
  dump_first_reads("desc_reads.txt");
  dump_region("tx_cpl.txt", TX_CPL_BASE, THIRD * 16);
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));
endtask

// Category ring frames read behind a frame that waits on a busy medium for longer than their
// lifetime plus half the range of a 16-bit microsecond stamp
task automatic test_tx_life_carry_long();
  localparam int unsigned RING_EXP = 4;
  localparam int unsigned HELD = 3;
  localparam logic [15:0] LIFETIME_US = 16'd1000;
  localparam int unsigned PLAN_US = 300;
  phy_rate_t rate;
  longint start;
  int unsigned busy_us;
  int fd;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 14000000;

  // A shorter wait, given as a plusarg, tells a stamp that wrapped from a lifetime never taken
  busy_us = 36000;
  void'($value$plusargs("busy_us=%d", busy_us));
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  ring_setup(AC_BE, TX_RING_BASE, RING_EXP);
  ring_lifetime_setup(AC_BE, 16'd0);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 8);
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "w");
  $fwrite(fd, "INFO mac %h peer %h tid 0 rate %h\n", u_phy.mac_addr, u_phy.peer_addr, rate);
  $fclose(fd);
  queue_logged(AC_BE, TX_RING_BASE, RING_EXP, 1, 4'd0, KIND_QOS_DATA, 0, HELD + 1, 600,
               32'hE900_0000);
  read_watch_base  = TX_RING_BASE;
  read_watch_slots = 1 << RING_EXP;
  read_first_cycle.delete();
  read_watch_on = 1'b1;

  // Ring three frames with no lifetime set and the medium busy
  u_phy.cca_external = 1;
  progress("medium busy, three frames on AC_BE with no lifetime");
  reg_write(ring_host_reg(AC_BE), 32'(HELD));
  start = cycle;
  while (!read_first_cycle.exists(HELD - 1) && cycle - start < 100 * CYC_PER_US) @(posedge clk);
  if (!read_first_cycle.exists(HELD - 1)) fail("the descriptors of the three frames were not read");

  // Give the later frames a lifetime once the first one is planned without one
  repeat (PLAN_US * CYC_PER_US) @(posedge clk);
  ring_lifetime_setup(AC_BE, LIFETIME_US);
  write_info(
      $sformatf(
      "tx_life_carry_long ring %0d lifetime_us %0d lifetime_cycle %0d", AC_BE, LIFETIME_US, cycle));
  progress($sformatf("lifetime %0d us set, medium busy for %0d us more", LIFETIME_US, busy_us));
  repeat (busy_us * CYC_PER_US) @(posedge clk);
  if (u_phy.psdus_sent != 0) fail("PSDU sent while the medium was busy");
  u_phy.cca_external = 0;
  write_info($sformatf("release_cycle %0d", cycle));
  progress("medium idle");
  wait_completions(TX_CPL_BASE, HELD, 1000000, "frames held behind the busy medium", 600000);

  // One more frame, read after the release
  reg_write(ring_host_reg(AC_BE), 32'(HELD + 1));
  wait_completions(TX_CPL_BASE, HELD + 1, 600000, "all completions", 300000);
  repeat (300 * CYC_PER_US) @(posedge clk);
  read_watch_on = 1'b0;
  dump_first_reads("desc_reads.txt");
  dump_region("tx_cpl.txt", TX_CPL_BASE, (HELD + 1) * 16);
  progress($sformatf("%0d PSDUs sent, %0d responses", u_phy.psdus_sent, u_phy.responses_sent));
endtask
