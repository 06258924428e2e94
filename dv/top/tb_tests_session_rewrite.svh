// Transmit session entries written again in mid-exchange

localparam logic [3:0] REWRITE_TID = 4'd0;
localparam int unsigned REWRITE_RING_EXP = 8;
localparam int unsigned REWRITE_WIN = 16;
localparam int unsigned REWRITE_LENGTH = 300;
localparam int unsigned REWRITE_SSN_STEP = 1024;
localparam logic [31:0] REWRITE_RETRY = 32'h0000_0101;
localparam int unsigned REWRITE_WAIT_CYC = 200000;
localparam int unsigned REWRITE_STALL_CYC = 150000;
localparam int unsigned REWRITE_SETTLE_CYC = 20 * CYC_PER_US;
localparam int unsigned REWRITE_LATE_CYC = 80 * CYC_PER_US;

// AIFSN 3 and a contention window of 0, so a start follows the idle medium by a fixed time
localparam logic [31:0] REWRITE_EDCA_BE = 32'h0000_0003;

typedef enum int {
  REWRITE_AT_DOORBELL,
  REWRITE_AT_READ,
  REWRITE_AT_STAGED,
  REWRITE_AT_START,
  REWRITE_AT_REQUEST,
  REWRITE_AT_TXEND,
  REWRITE_AT_ANSWER,
  REWRITE_AT_LOST,
  REWRITE_AT_LATE,
  REWRITE_AT_FAILED
} rewrite_point_e;

typedef struct {
  rewrite_point_e point;
  int             offset;
  int unsigned    victims;
  int unsigned    news;
  int unsigned    free_after;
  int unsigned    again;
  int unsigned    ahead;
  int unsigned    txop_us;
} rewrite_round_t;

int rewrite_fd = 0;
int unsigned rewrite_posted = 0;
logic [11:0] rewrite_next_sn = '0;
longint rewrite_lead = -1;
int unsigned rewrite_txop_us = 0;
longint rewrite_cmd_accept = 0;
longint rewrite_cmd_latency = 2;
bit rewrite_abort = 1'b0;
longint rewrite_buf_read[int unsigned];

// Note each table command the register port takes
always @(posedge clk) begin
  if (host_reg_aw_valid && reg_host_aw_ready && host_reg_aw.addr == REG_TBL_CMD)
    rewrite_cmd_accept <= cycle;
end

// Note the first buffer read of every session ring MSDU
always @(posedge clk) begin
  if (mac_mem_ar_valid && mem_mac_ar_ready && mac_mem_ar.id == AXI_ID_TX_DATA &&
      mac_mem_ar.addr >= TX_BUF_BASE + AXI_ADDR_W'(4 * 1024) * 'h1000 &&
      mac_mem_ar.addr < TX_BUF_BASE + AXI_ADDR_W'(5 * 1024) * 'h1000) begin
    int unsigned index;
    index = int'((mac_mem_ar.addr - TX_BUF_BASE) / 'h1000) - 4 * 1024;
    if (!rewrite_buf_read.exists(index)) rewrite_buf_read[index] = cycle;
  end
end

// Reset, one station, session 0 on ring 4 and empty logs
task automatic rewrite_setup(input string name, input logic [11:0] ssn);
  int fd;
  phy_rate_t rate;
  rate = vht_rate(7, 1, BW_80, 1'b0, 1'b0);
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_RETRY_LIMIT, REWRITE_RETRY);
  reg_write(REG_EDCA_BE, REWRITE_EDCA_BE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_7991, 1'b0);
  session_entry_write(0, 1, REWRITE_TID, ssn, REWRITE_WIN, 16'd0, 1'b1);
  ring_setup(4, TX_RING_BASE, REWRITE_RING_EXP);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 8);
  u_phy.peer_open_session(REWRITE_TID, ssn);
  fd = $fopen({out_dir, "/tx_msdus.txt"}, "w");
  $fwrite(fd, "INFO mac %h peer %h tid %0d ssn %0d rate %h\n", u_phy.mac_addr, u_phy.peer_addr,
          REWRITE_TID, ssn, rate);
  $fclose(fd);
  write_info($sformatf(
             "%s tid %0d ssn %0d win %0d retry_limit %0d",
             name,
             REWRITE_TID,
             ssn,
             REWRITE_WIN,
             REWRITE_RETRY[15:8]
             ));
  rewrite_fd = $fopen({out_dir, "/rewrites.txt"}, "w");
  $fwrite(rewrite_fd, "SETUP %0d %0d\n", ssn, cycle);
  rewrite_posted = 0;
  rewrite_next_sn = ssn;
  rewrite_lead = -1;
  rewrite_txop_us = 0;
  rewrite_abort = 1'b0;
  rewrite_buf_read.delete();
  read_watch_base  = TX_RING_BASE;
  read_watch_slots = 1 << REWRITE_RING_EXP;
  read_first_cycle.delete();
  read_watch_on = 1'b1;
endtask

// Queue count MSDUs behind the last one and ring the doorbell
task automatic rewrite_post(input int unsigned round, input int unsigned count,
                            input logic [31:0] cookie_base);
  queue_logged(4, TX_RING_BASE, REWRITE_RING_EXP, 1, REWRITE_TID, KIND_QOS_DATA, rewrite_posted,
               count, REWRITE_LENGTH, cookie_base);
  rewrite_posted += count;
  reg_write(ring_host_reg(4), 32'(rewrite_posted));
  $fwrite(rewrite_fd, "POST %0d %0d %0d %0d\n", round, rewrite_posted - count, count, cycle);
endtask

// Load the next setup's entry into the table window, short of its command
task automatic rewrite_stage(input logic [11:0] ssn);
  tx_sess_entry_t entry;
  logic [127:0] data;
  entry = '0;
  entry.valid = 1'b1;
  entry.station = STA_W'(1);
  entry.tid = REWRITE_TID;
  entry.win_size = 7'(REWRITE_WIN);
  entry.ssn = ssn;
  data = 128'(entry);
  reg_write(REG_TBL_TABLE, 32'(TBL_TX_SESS));
  reg_write(REG_TBL_INDEX, 32'd0);
  for (int i = 0; i < 4; i++) reg_write(16'(REG_TBL_DATA0 + 4 * i), data[32*i+:32]);
endtask

// Issue the loaded command, open the peer's new window and wait for DONE
task automatic rewrite_fire(input int unsigned round, input string label, input int offset,
                            input logic [11:0] ssn);
  longint posted;
  logic [31:0] status;
  posted = cycle;
  u_phy.peer_open_session(REWRITE_TID, ssn);
  reg_write(REG_TBL_CMD, 32'h1);
  rewrite_cmd_latency = rewrite_cmd_accept - posted;
  do begin
    reg_read(REG_TBL_STATUS, status);
    if (cycle - posted > REWRITE_WAIT_CYC) begin
      fail($sformatf("round %0d: session write not done within %0d cycles", round, REWRITE_WAIT_CYC
           ));
      rewrite_abort = 1'b1;
      break;
    end
  end while (status[0] || !status[1]);
  if (status[2]) fail($sformatf("round %0d: session write refused", round));
  $fwrite(rewrite_fd, "WRITE %0d %s %0d %0d %0d %0d %0d\n", round, label, offset, posted,
          rewrite_cmd_accept, cycle, ssn);
  progress($sformatf(
           "round %0d: %s %0d, SSN %0d taken at cycle %0d, done at %0d",
           round,
           label,
           offset,
           ssn,
           rewrite_cmd_accept,
           cycle
           ));
endtask

// Wait until the descriptors, or the buffers, of MSDUs first to first + count - 1 are read
task automatic rewrite_wait_reads(input int unsigned first, input int unsigned count,
                                  input bit buffers, input string what);
  longint start;
  bit seen;
  start = cycle;
  do begin
    seen = 1'b1;
    for (int unsigned i = first; i < first + count; i++) begin
      if (buffers ? !rewrite_buf_read.exists(i) : !read_first_cycle.exists(i)) seen = 1'b0;
    end
    if (!seen) begin
      repeat (16) @(posedge clk);
      if (cycle - start > REWRITE_WAIT_CYC) begin
        fail($sformatf("%s: not read within %0d cycles", what, REWRITE_WAIT_CYC));
        rewrite_abort = 1'b1;
        return;
      end
    end
  end while (!seen);
endtask

// Wait for a start request raised after a cycle
task automatic rewrite_wait_request(input longint after, output longint at);
  while (u_phy.last_txreq_rise <= after) begin
    @(posedge clk);
    if (cycle - after > REWRITE_WAIT_CYC) begin
      fail($sformatf("no start request within %0d cycles of cycle %0d", REWRITE_WAIT_CYC, after));
      rewrite_abort = 1'b1;
      break;
    end
  end
  at = u_phy.last_txreq_rise;
endtask

// Wait for the transmit end of PSDU index, then optionally for the reception that answers it
task automatic rewrite_wait_end(input int unsigned index, input bit answer, output longint at);
  longint start;
  start = cycle;
  while (u_phy.psdus_sent <= index) begin
    @(posedge clk);
    if (cycle - start > REWRITE_WAIT_CYC) begin
      fail($sformatf("PSDU %0d not sent within %0d cycles", index, REWRITE_WAIT_CYC));
      rewrite_abort = 1'b1;
      at = cycle;
      return;
    end
  end
  at = u_phy.last_txend_cycle;
  if (!answer) return;
  while (u_phy.last_rxend_cycle <= at) begin
    @(posedge clk);
    if (cycle - start > REWRITE_WAIT_CYC) begin
      fail($sformatf("no answer to PSDU %0d within %0d cycles", index, REWRITE_WAIT_CYC));
      rewrite_abort = 1'b1;
      break;
    end
  end
  at = u_phy.last_rxend_cycle;
endtask

// One round: MSDUs of the present setup, the entry written at the round's point, new MSDUs
task automatic rewrite_round(input int unsigned round, input rewrite_round_t plan,
                             input logic [31:0] cookie_base);
  int unsigned first;
  int unsigned index;
  longint mark;
  longint target;
  logic [11:0] new_ssn;
  logic [127:0] last;
  logic [31:0] hw_index;
  bit busy;
  first = rewrite_posted;
  index = u_phy.psdus_sent;
  busy  = plan.point inside {REWRITE_AT_READ, REWRITE_AT_STAGED, REWRITE_AT_START};

  // Set the round's TXOP limit, under which the next plan is made while a PPDU is on air
  if (plan.txop_us != rewrite_txop_us) begin
    reg_write(REG_EDCA_BE, 32'(plan.txop_us << 16) | REWRITE_EDCA_BE);
    rewrite_txop_us = plan.txop_us;
  end

  // Give new MSDU k the window slot of the present setup's MSDU k
  new_ssn = rewrite_next_sn + 12'(REWRITE_SSN_STEP);
  rewrite_stage(new_ssn);

  // Send this round's MSDUs of the present setup, late from the host for a late round
  if (busy) u_phy.cca_external = 1;
  if (plan.point == REWRITE_AT_LATE) begin
    u_mem.slow_lo = TX_BUF_BASE + AXI_ADDR_W'(4 * 1024 + first) * 'h1000;
    u_mem.slow_hi = TX_BUF_BASE + AXI_ADDR_W'(4 * 1024 + first + plan.victims) * 'h1000;
    u_mem.slow_latency = REWRITE_LATE_CYC;
  end

  // Fail the buffer read of the last one for a failed-read round
  if (plan.point == REWRITE_AT_FAILED) begin
    u_mem.add_read_error(TX_BUF_BASE + AXI_ADDR_W'(4 * 1024 + first + plan.victims - 1) * 'h1000,
                         TX_BUF_BASE + AXI_ADDR_W'(4 * 1024 + first + plan.victims) * 'h1000 - 1,
                         AXI_RESP_SLVERR);
  end
  if (plan.point == REWRITE_AT_LOST) u_phy.lost_response_psdus.push_back(index);
  progress($sformatf(
           "round %0d: %0d MSDUs of %0d octets from SN %0d%s",
           round,
           plan.victims,
           REWRITE_LENGTH,
           rewrite_next_sn,
           busy ? ", medium busy" : ""
           ));
  rewrite_post(round, plan.victims, cookie_base);
  mark = cycle;

  // Reach the round's point in the exchange
  case (plan.point)
    REWRITE_AT_DOORBELL: repeat (plan.offset) @(posedge clk);
    REWRITE_AT_READ: begin
      rewrite_wait_reads(first, plan.victims, 1'b0, "descriptors");
      repeat (plan.offset) @(posedge clk);
    end
    REWRITE_AT_STAGED: begin
      rewrite_wait_reads(first, plan.victims, 1'b1, "buffers");
      repeat (plan.offset) @(posedge clk);
      if (plan.ahead != 0) rewrite_post(round, plan.ahead, cookie_base);
    end
    REWRITE_AT_START: begin
      rewrite_wait_reads(first, plan.victims, 1'b1, "buffers");
      repeat (2 * CYC_PER_US) @(posedge clk);
      u_phy.cca_external = 0;
      mark = cycle;
      if (rewrite_lead < 0) begin
        rewrite_wait_request(mark, target);
        rewrite_lead = target - mark;
        progress($sformatf("start request %0d cycles after the medium went idle", rewrite_lead));
        repeat (plan.offset) @(posedge clk);
      end else begin
        target = mark + rewrite_lead + longint'(plan.offset) - rewrite_cmd_latency;
        while (cycle < target) @(posedge clk);
      end
    end
    REWRITE_AT_REQUEST, REWRITE_AT_LATE, REWRITE_AT_FAILED: begin
      rewrite_wait_request(mark, mark);
      repeat (plan.offset) @(posedge clk);
    end
    REWRITE_AT_TXEND, REWRITE_AT_LOST: begin
      rewrite_wait_end(index, 1'b0, mark);
      repeat (plan.offset) @(posedge clk);
    end
    REWRITE_AT_ANSWER: begin
      rewrite_wait_end(index, 1'b1, mark);
      repeat (plan.offset) @(posedge clk);
    end
    default: ;
  endcase
  if (rewrite_abort) return;

  // Write the entry again and post new MSDUs at once
  rewrite_fire(round, plan.point.name(), plan.offset, new_ssn);
  rewrite_next_sn = new_ssn + 12'(plan.news);
  rewrite_post(round, plan.news, cookie_base);

  // Write it once more while the first new MSDUs are planned
  if (plan.again != 0) begin
    repeat (plan.again) @(posedge clk);
    new_ssn = new_ssn + 12'(REWRITE_SSN_STEP);
    rewrite_stage(new_ssn);
    rewrite_fire(round, "AGAIN", int'(plan.again), new_ssn);
    rewrite_next_sn = new_ssn + 12'(plan.news);
    rewrite_post(round, plan.news, cookie_base);
  end

  // Free the medium and let every MSDU so far complete
  if (busy) begin
    repeat (plan.free_after) @(posedge clk);
    u_phy.cca_external = 0;
  end
  wait_completions(TX_CPL_BASE, rewrite_posted, 1000000, $sformatf("round %0d", round),
                   REWRITE_STALL_CYC);
  u_mem.slow_lo = '1;
  u_mem.slow_hi = '0;
  u_mem.clear_read_errors();
  last = peek128(TX_CPL_BASE + 16 * (rewrite_posted - 1));
  if (!last[63]) rewrite_abort = 1'b1;
  repeat (REWRITE_SETTLE_CYC) @(posedge clk);

  // Read the consumer index once every completion so far is written
  reg_read(ring_host_reg(4) + 16'd4, hw_index);
  $fwrite(rewrite_fd, "INDEX %0d %0d %0d %0d\n", round, hw_index[15:0], rewrite_posted, cycle);
endtask

// Watch the air for late completions, then dump the run for the checker
task automatic rewrite_finish(input int unsigned rounds);
  logic [31:0] hw_index;
  int fd;
  repeat (100 * CYC_PER_US) @(posedge clk);
  read_watch_on = 1'b0;
  reg_read(ring_host_reg(4) + 16'd4, hw_index);
  progress($sformatf(
           "%0d MSDUs posted in %0d rounds, consumer index %0d, %0d PSDUs sent",
           rewrite_posted,
           rounds,
           hw_index[15:0],
           u_phy.psdus_sent
           ));
  write_info($sformatf("msdus %0d rounds %0d hw_index %0d", rewrite_posted, rounds, hw_index[15:0]
             ));
  $fclose(rewrite_fd);
  rewrite_fd = 0;
  dump_first_reads("desc_reads.txt");
  fd = $fopen({out_dir, "/buf_reads.txt"}, "w");
  foreach (rewrite_buf_read[i]) $fwrite(fd, "READ %0d %0d\n", i, rewrite_buf_read[i]);
  $fclose(fd);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 256 * 16);
endtask

// Entry written again at a series of points of the earlier setup's exchange
task automatic test_tx_session_rewrite_sweep();
  rewrite_round_t rounds[$];
  watchdog_cycles = 6000000;
  rounds = '{
      '{REWRITE_AT_DOORBELL, 0, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_DOORBELL, 48, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_DOORBELL, 64, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_DOORBELL, 80, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_DOORBELL, 96, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_DOORBELL, 200, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_READ, 0, 4, 3, 5 * CYC_PER_US, 0, 0, 0},
      '{REWRITE_AT_STAGED, 2 * CYC_PER_US, 4, 3, CYC_PER_US, 0, 0, 0},
      '{REWRITE_AT_START, 2, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_START, -24, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_START, -8, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_START, -4, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_START, -1, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_START, 0, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_START, 3, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_START, 8, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_REQUEST, 50 * CYC_PER_US, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_TXEND, 0, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_TXEND, 40 * CYC_PER_US, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_ANSWER, 0, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_ANSWER, 30, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_LOST, 10 * CYC_PER_US, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_LOST, 60 * CYC_PER_US, 4, 3, 0, 0, 0, 0},
      '{REWRITE_AT_FAILED, 2, 4, 5, 0, 0, 0, 0},
      '{REWRITE_AT_LATE, 2, 4, 5, 0, 0, 0, 3000},
      '{REWRITE_AT_FAILED, 2, 4, 5, 0, 0, 0, 3000},
      '{REWRITE_AT_FAILED, 8, 4, 5, 0, 0, 0, 3000},
      '{REWRITE_AT_FAILED, 100, 4, 5, 0, 0, 0, 3000},
      '{REWRITE_AT_TXEND, 0, 4, 5, 0, 0, 0, 3000},
      '{REWRITE_AT_ANSWER, 0, 4, 5, 0, 0, 0, 3000}
  };
  rewrite_setup("tx_session_rewrite_sweep", 12'd3900);
  foreach (rounds[r]) begin
    rewrite_round(r, rounds[r], 32'hC700_0000);
    if (rewrite_abort) begin
      fail($sformatf("round %0d did not complete, sweep ended", r));
      break;
    end
  end
  rewrite_finish(rounds.size());
endtask

// Entry written again while a planned A-MPDU of the earlier setup waits behind a busy medium
task automatic test_tx_session_rewrite_unsent();
  rewrite_round_t rounds[$];
  watchdog_cycles = 4000000;
  rounds = '{
      '{REWRITE_AT_STAGED, 2 * CYC_PER_US, 6, 6, 0, 0, 0, 0},
      '{REWRITE_AT_STAGED, 2 * CYC_PER_US, 6, 6, CYC_PER_US, 0, 0, 0},
      '{REWRITE_AT_STAGED, 5 * CYC_PER_US, 6, 6, 20 * CYC_PER_US, 0, 0, 0},
      '{REWRITE_AT_STAGED, 2 * CYC_PER_US, 6, 6, 80 * CYC_PER_US, 0, 0, 0},
      '{REWRITE_AT_STAGED, 2 * CYC_PER_US, 6, 3, 10 * CYC_PER_US, 3 * CYC_PER_US, 0, 0},
      '{REWRITE_AT_STAGED, 40, 6, 3, 5 * CYC_PER_US, 200, 0, 0},
      '{REWRITE_AT_STAGED, 0, 6, 3, 2 * CYC_PER_US, 0, 6, 0},
      '{REWRITE_AT_STAGED, 0, 12, 3, 0, 0, 4, 0}
  };
  rewrite_setup("tx_session_rewrite_unsent", 12'd2000);
  foreach (rounds[r]) begin
    rewrite_round(r, rounds[r], 32'hC800_0000);
    if (rewrite_abort) begin
      fail($sformatf("round %0d did not complete, test ended", r));
      break;
    end
  end
  rewrite_finish(rounds.size());
endtask
