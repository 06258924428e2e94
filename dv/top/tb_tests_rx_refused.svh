// Receive stores refused for a slot still held

localparam int unsigned REFUSED_BUFFERS = 23;
localparam int unsigned REFUSED_CPL_SIZE_EXP = 4;
localparam logic [15:0] REFUSED_REG_HW_INDEX = 16'h1004;
localparam logic [15:0] REFUSED_REG_STA_RX_MPDUS = 16'h2034;
localparam logic [15:0] REFUSED_REG_STA_RX_OCTETS = 16'h2038;

// Log a host step in the peer's record, for the checker
task automatic refused_log(input string line);
  int fd;
  fd = $fopen({out_dir, "/rx_psdu.txt"}, "a");
  $fwrite(fd, "%s\n", line);
  $fclose(fd);
endtask

// Log both hardware indices of the receive rings
task automatic refused_log_indices(input string what);
  logic [31:0] buffer_index;
  logic [31:0] completion_index;
  reg_read(REFUSED_REG_HW_INDEX + 16'(8 * REG_RING_RX_BUF), buffer_index);
  reg_read(REFUSED_REG_HW_INDEX + 16'(8 * REG_RING_RX_CPL), completion_index);
  progress($sformatf("%s: buffer ring index %0d, completion ring index %0d", what,
                     buffer_index[15:0], completion_index[15:0]));
  refused_log($sformatf("INDEX %0d %0d", buffer_index[15:0], completion_index[15:0]));
endtask

// Wait until count entries of the second pass (phase 0) sit in the completion ring
task automatic refused_wait_second_pass(input int unsigned count, input longint timeout);
  longint start;
  int unsigned seen;
  start = cycle;
  seen  = 0;
  while (seen < count) begin
    logic [127:0] entry;
    entry = peek128(RX_CPL_BASE + 16 * seen);
    if (!entry[39]) begin
      seen++;
    end else begin
      repeat (64) @(posedge clk);
      if (cycle - start > timeout) begin
        fail($sformatf("second pass: %0d of %0d completions after %0d cycles", seen, count,
                       timeout));
        return;
      end
    end
  end
  progress($sformatf("second pass: %0d completions", count));
endtask

// Read the receive counters once, for the checker
task automatic refused_log_counters();
  logic [31:0] value;
  string line;
  line = "counters";
  for (int offset = 'h500; offset <= 'h52C; offset += 4) begin
    reg_read(16'(offset), value);
    line = {line, $sformatf(" %0d", value)};
  end
  reg_read(REFUSED_REG_STA_RX_MPDUS, value);
  line = {line, $sformatf(" %0d", value)};
  reg_read(REFUSED_REG_STA_RX_OCTETS, value);
  line = {line, $sformatf(" %0d", value)};
  write_info(line);
endtask

// Set up 23 buffers, the session at SN 94 and a completion ring of 2^size_exp entries
task automatic refused_setup(input string name, input phy_rate_t rate, input int unsigned size_exp);
  watchdog_cycles = 1500000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  rx_session_setup(0, 1, RX_TID, 12'd94, 16'd20000);
  rx_rings_setup(5, REFUSED_BUFFERS);
  ring_setup(TABLE_RING_RX_CPL, RX_CPL_BASE, size_exp);
  u_phy.peer_answers = 1'b0;
  write_info($sformatf("%s mac %h peer %h ssn 94 hole_us 20000 cpl_size %0d", name, u_phy.mac_addr,
                       u_phy.peer_addr, 1 << size_exp));
endtask

// Send one A-MPDU of the given SNs and wait for its block ack
task automatic refused_send(input phy_rate_t rate, input int unsigned sns[$], input string what);
  octets_t psdu;
  octets_t mpdus[$];
  int unsigned flags[$];
  foreach (sns[i]) flags.push_back(0);
  build_rx_psdu(rate, sns, flags, 100, 400, psdu, mpdus);
  progress(what);
  rx_exchange(rate, psdu, 1'b1);
endtask

// Send a BlockAckReq once the air is free and wait for its block ack
task automatic refused_bar(input logic [11:0] ssn, input int unsigned psdus);
  while (u_phy.tx_active) @(posedge clk);
  progress($sformatf("BlockAckReq to %0d", ssn));
  peer_bar(ssn);
  wait_psdus(psdus, 20000, "block ack to the BlockAckReq");
endtask

// Deliver the refused SNs again, release them, and dump what the host sees
task automatic refused_finish(input phy_rate_t rate, input string dump_name,
                              input int unsigned size_exp);
  int unsigned sns[$];
  sns = '{120, 175, 176};
  refused_send(rate, sns, "SNs 120, 175 and 176");
  refused_bar(12'd175, 6);
  if (size_exp == REFUSED_CPL_SIZE_EXP) refused_wait_second_pass(7, 400000);
  else wait_completions(RX_CPL_BASE, 23, 400000, "receive completions");
  repeat (20000) @(posedge clk);
  refused_log_indices("end");
  dump_region(dump_name, RX_CPL_BASE, 16 << size_exp);
  refused_log_counters();
  for (int i = 0; i < REFUSED_BUFFERS; i++) begin
    dump_region($sformatf("rx_buf%0d.txt", i), RX_BUF_BASE + AXI_ADDR_W'(i) * RX_BUF_STRIDE, 512);
  end
endtask

// A BlockAckReq moves the window past MPDUs whose drain waits for a full
// completion ring, and later SNs that fall on their slots are refused (DR-2)
task automatic test_rx_slot_refused();
  int unsigned sns[$];
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  refused_setup("rx_slot_refused", rate, REFUSED_CPL_SIZE_EXP);

  // Fill the completion ring and leave one completion waiting
  for (int sn = 94; sn <= 110; sn++) sns.push_back(sn);
  refused_send(rate, sns, "SNs 94 to 110, one more than the completion ring holds");
  wait_completions(RX_CPL_BASE, 16, 400000, "first pass");
  repeat (20000) @(posedge clk);

  // Store two MPDUs whose drain waits, move the window past them, then offer their slots
  sns = '{111, 112};
  refused_send(rate, sns, "SNs 111 and 112 stored behind the waiting completion");
  repeat (5000) @(posedge clk);
  refused_bar(12'd120, 3);
  sns = '{121, 175, 176};
  refused_send(rate, sns, "SN 121, then 175 and 176 on the slots of 111 and 112");
  repeat (20000) @(posedge clk);
  refused_log_indices("completion ring full");
  dump_region("rx_cpl_first.txt", RX_CPL_BASE, 16 << REFUSED_CPL_SIZE_EXP);

  // Consume the first pass and let the drain go on
  progress("host consumes 16 completions");
  refused_log("CONSUME 16");
  reg_write(ring_host_reg(REG_RING_RX_CPL), 32'd16);
  refused_wait_second_pass(3, 400000);
  repeat (20000) @(posedge clk);
  refused_log_indices("drain caught up");
  refused_finish(rate, "rx_cpl_second.txt", REFUSED_CPL_SIZE_EXP);
endtask

// The same window moves while host memory takes no write, so the drain of
// 111 and 112 has no result when 175 and 176 arrive on their slots (DR-2)
task automatic test_rx_slot_refused_stall();
  int unsigned sns[$];
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  refused_setup("rx_slot_refused_stall", rate, 6);
  for (int sn = 94; sn <= 110; sn++) sns.push_back(sn);
  refused_send(rate, sns, "SNs 94 to 110");
  wait_completions(RX_CPL_BASE, 17, 400000, "receive completions");
  repeat (5000) @(posedge clk);

  // Stall host memory, then store, move the window and offer the held slots
  progress("host memory stops taking addresses");
  refused_log("STALL");
  u_mem.ready_percent = 0;
  sns = '{111, 112};
  refused_send(rate, sns, "SNs 111 and 112 stored, their writes stalled");
  repeat (5000) @(posedge clk);
  refused_bar(12'd120, 3);
  sns = '{121, 175, 176};
  refused_send(rate, sns, "SN 121, then 175 and 176 on the slots of 111 and 112");
  repeat (20000) @(posedge clk);

  // Resume host memory and let the drain catch up
  progress("host memory takes addresses again");
  refused_log("RESUME");
  u_mem.ready_percent = 80;
  wait_completions(RX_CPL_BASE, 19, 400000, "receive completions");
  repeat (20000) @(posedge clk);
  refused_log_indices("drain caught up");
  refused_finish(rate, "rx_cpl_first.txt", 6);
endtask
