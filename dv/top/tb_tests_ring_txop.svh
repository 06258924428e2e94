// Category ring bursts: retries, drops, TXOP splits, group frames and key writes

localparam int unsigned RB_RING_EXP = 6;
localparam int unsigned RB_STATION = 1;
localparam logic [15:0] RB_REG_EDCA_VO = 16'h014C;
localparam logic [31:0] RB_EDCA_VO_LOW = 32'h0000_0322;
localparam logic [7:0] RB_BASIC_RATES = 8'h15;

// Faults planted on one frame
localparam int unsigned RB_FAULT_NONE = 0;
localparam int unsigned RB_FAULT_DESC = 1;
localparam int unsigned RB_FAULT_LONG = 2;
localparam int unsigned RB_FAULT_BUF = 3;
localparam int unsigned RB_FAULT_SLOW = 4;

// Buffer octets a slow frame gets on time, and the latency of the rest
localparam int unsigned RB_SLOW_HEAD = 512;
localparam int unsigned RB_SLOW_CYC = 40 * CYC_PER_US;

typedef struct {
  int unsigned length;
  int unsigned descs;
  logic [3:0]  tid;
  bit          group;
  bit          no_ack;
  int unsigned fault;
} rb_frame_t;

int unsigned rb_frames = 0;
int unsigned rb_slots[int unsigned];
int unsigned rb_cpl_exp = 4;
int unsigned rb_cpl_taken = 0;

function automatic logic [AXI_ADDR_W-1:0] rb_ring_base(input int unsigned ring);
  return TX_RING_BASE + AXI_ADDR_W'(ring) * 'h4000;
endfunction

function automatic logic [AXI_ADDR_W-1:0] rb_buffer(input int unsigned ring,
                                                    input int unsigned slot);
  return TX_BUF_BASE + AXI_ADDR_W'(ring) * 'h10_0000 + AXI_ADDR_W'(slot % 256) * 'h1000;
endfunction

function automatic rb_frame_t rb_frame(input int unsigned length, input logic [3:0] tid,
                                       input int unsigned fault = RB_FAULT_NONE,
                                       input bit group = 1'b0, input bit no_ack = 1'b0,
                                       input int unsigned descs = 1);
  rb_frame_t frame;
  frame.length = length;
  frame.descs = descs;
  frame.tid = tid;
  frame.group = group;
  frame.no_ack = no_ack;
  frame.fault = fault;
  return frame;
endfunction

// Reset, the peer station, one category ring and the completion ring, and empty logs
task automatic rb_setup(input string name, input phy_rate_t rate, input int unsigned cpl_exp,
                        input int unsigned ring, input int unsigned txop_us,
                        input logic [7:0] short_limit);
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(RB_STATION, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  ring_setup(ring, rb_ring_base(ring), RB_RING_EXP);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, cpl_exp);
  reg_write(RB_REG_EDCA_VO, {16'(txop_us), RB_EDCA_VO_LOW[15:0]});
  reg_write(REG_RETRY_LIMIT, {16'd0, 8'd4, short_limit});
  rb_frames = 0;
  rb_slots.delete();
  rb_cpl_exp = cpl_exp;
  rb_cpl_taken = 0;
  clear_file("ring_frames.txt");
  clear_file("ring_cpl.txt");
  write_info($sformatf("%s mac %h peer %h rate %h txop_us %0d retry_limit %0d basic_rates %0d",
                       name, u_phy.mac_addr, u_phy.peer_addr, rate, txop_us, short_limit,
                       RB_BASIC_RATES));
  write_info($sformatf("cpl_exp %0d ring_exp %0d", cpl_exp, RB_RING_EXP));
endtask

// Write one frame's descriptors from the ring's next slot, plant its fault and log it
task automatic rb_queue(input int unsigned ring, input rb_frame_t frame,
                        input int unsigned station = RB_STATION);
  int fd;
  int unsigned slot;
  logic [31:0] cookie;
  if (!rb_slots.exists(ring)) rb_slots[ring] = 0;
  slot = rb_slots[ring];
  cookie = 32'hA500_0000 + 32'(ring << 12) + 32'(rb_frames);
  fd = $fopen({out_dir, "/ring_frames.txt"}, "a");
  $fwrite(fd, "FRAME %0d %h %0d %0d %0d %0d %0d %0d %0d %0d %0d ", rb_frames, cookie, ring, slot,
          frame.descs, frame.tid, frame.group, frame.no_ack, frame.fault, station,
          frame.length);
  for (int k = 0; k < int'(frame.descs); k++) begin
    tx_desc_t desc;
    logic [AXI_ADDR_W-1:0] buffer;
    buffer = rb_buffer(ring, slot + k);
    desc = make_desc(station, frame.tid, buffer, frame.length, cookie, 1'b0);
    desc.first = (k == 0);
    desc.last = (k == int'(frame.descs) - 1);
    desc.no_ack = frame.no_ack;
    if (frame.group) begin
      desc.group = 1'b1;
      desc.da = 48'hFF_FF_FF_FF_FF_FF;
    end
    for (int i = 0; i < int'(frame.length); i++) begin
      u_mem.poke_byte(buffer + AXI_ADDR_W'(i), 8'(cookie[7:0] * 7 + k * 29 + i));
      $fwrite(fd, "%02h", 8'(cookie[7:0] * 7 + k * 29 + i));
    end
    write_desc(rb_ring_base(ring), RB_RING_EXP, slot + k, desc);
  end
  $fwrite(fd, "\n");
  $fclose(fd);

  // Plant the fault
  case (frame.fault)
    RB_FAULT_DESC: begin
      u_mem.add_read_error(rb_ring_base(ring) + 32 * ((slot) % (1 << RB_RING_EXP)),
                           rb_ring_base(ring) + 32 * ((slot) % (1 << RB_RING_EXP)) + 31,
                           AXI_RESP_SLVERR);
    end
    RB_FAULT_BUF: begin
      u_mem.add_read_error(rb_buffer(ring, slot), rb_buffer(ring, slot) + 'hFFF, AXI_RESP_SLVERR);
    end
    RB_FAULT_SLOW: begin
      u_mem.slow_lo = rb_buffer(ring, slot) + RB_SLOW_HEAD;
      u_mem.slow_hi = rb_buffer(ring, slot) + 'hFFF;
      u_mem.slow_latency = RB_SLOW_CYC;
    end
    default: ;
  endcase
  rb_slots[ring] = slot + frame.descs;
  rb_frames++;
endtask

// Hand every taken slot back and log when the write was answered
task automatic rb_give_back();
  int fd;
  reg_write(ring_host_reg(REG_RING_TX_CPL), 32'(rb_cpl_taken % 65536));
  fd = $fopen({out_dir, "/ring_cpl.txt"}, "a");
  $fwrite(fd, "GIVE %0d %0d\n", rb_cpl_taken, cycle);
  $fclose(fd);
endtask

// Take completions in ring order while their phase matches the host's pass, log each,
// and hand the slot back when give_back is set
task automatic rb_take(input int unsigned total, input bit give_back, input longint timeout,
                       input string what, input longint stall = 0);
  longint start;
  longint last_seen;
  start = cycle;
  last_seen = cycle;
  while (rb_cpl_taken < total) begin
    int unsigned slot;
    bit phase;
    tx_cpl_t cpl;
    slot = rb_cpl_taken % (1 << rb_cpl_exp);
    phase = ((rb_cpl_taken >> rb_cpl_exp) % 2) == 0;
    cpl = peek128(TX_CPL_BASE + 16 * slot);
    if (cpl.phase == phase) begin
      int fd;
      fd = $fopen({out_dir, "/ring_cpl.txt"}, "a");
      $fwrite(fd, "CPL %0d %0d %0d %h\n", rb_cpl_taken, slot, cycle, 128'(cpl));
      $fclose(fd);
      rb_cpl_taken++;
      last_seen = cycle;
      if (give_back) rb_give_back();
      continue;
    end
    repeat (64) @(posedge clk);
    if (cycle - start > timeout || (stall != 0 && cycle - last_seen > stall)) begin
      fail($sformatf("%s: %0d of %0d completions after %0d cycles", what, rb_cpl_taken, total,
                     cycle - start));
      return;
    end
  end
  progress($sformatf("%s: %0d completions", what, total));
endtask


// Log the lost responses, the consumer index and the end of the run
task automatic rb_finish(input int unsigned ring);
  logic [31:0] hw_index;
  repeat (100 * CYC_PER_US) @(posedge clk);
  reg_read(ring_host_reg(ring) + 16'd4, hw_index);
  write_info($sformatf("hw_index %0d slots %0d end_cycle %0d", hw_index[15:0], rb_slots[ring],
                       cycle));
  u_mem.clear_read_errors();
  u_mem.slow_lo = '1;
  u_mem.slow_hi = '0;
  progress($sformatf("%0d PSDUs sent, %0d responses, consumer index %0d", u_phy.psdus_sent,
                     u_phy.responses_sent, hw_index[15:0]));
endtask

function automatic void rb_lose(input int unsigned psdus[$]);
  string text;
  u_phy.lost_response_psdus = psdus;
  text = "lost";
  foreach (psdus[i]) text = $sformatf("%s %0d", text, psdus[i]);
  write_info({text, " lost_end"});
endfunction

// Ten frames on AC_VO behind one doorbell, three ACKs lost on two frames
task automatic test_ring_burst_retry_mid();
  int unsigned lengths[10];
  phy_rate_t rate;
  lengths = '{1500, 300, 800, 1500, 100, 1200, 400, 1500, 600, 900};
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 2000000;
  rb_setup("ring_burst_retry_mid", rate, 5, AC_VO, 1504, 8'd7);
  rb_lose('{2, 5, 6});
  for (int i = 0; i < 10; i++) rb_queue(AC_VO, rb_frame(lengths[i], (i % 2) ? 4'd7 : 4'd6));
  progress("ten frames on AC_VO, the ACKs of PSDUs 2, 5 and 6 lost");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  rb_take(rb_frames, 1'b1, 1500000, "AC_VO completions", 400000);
  rb_finish(AC_VO);
endtask

// Drops in a burst while the completion ring is full: two failed descriptor reads, one
// chain too long for any PPDU, and good frames between them
task automatic test_ring_burst_drop_race();
  localparam int unsigned FILL = 13;
  localparam longint HOLD_CYC = 300 * CYC_PER_US;
  phy_rate_t rate;
  int unsigned first_burst;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 3000000;
  rb_setup("ring_burst_drop_race", rate, 4, AC_VO, 1504, 8'd7);
  rb_lose('{});

  // Leave three free slots in the 16-entry completion ring
  for (int i = 0; i < FILL; i++) rb_queue(AC_VO, rb_frame(200, 4'd6));
  progress($sformatf("%0d frames fill the completion ring but three slots", FILL));
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  rb_take(FILL, 1'b0, 1000000, "first frames", 300000);

  // The burst: a failed read ahead of a frame of the same SN, a chain past 11,454 octets
  first_burst = rb_frames;
  rb_queue(AC_VO, rb_frame(300, 4'd6, RB_FAULT_DESC));
  rb_queue(AC_VO, rb_frame(400, 4'd6));
  rb_queue(AC_VO, rb_frame(500, 4'd7));
  rb_queue(AC_VO, rb_frame(2000, 4'd6, RB_FAULT_LONG, 1'b0, 1'b0, 6));
  rb_queue(AC_VO, rb_frame(600, 4'd6));
  rb_queue(AC_VO, rb_frame(300, 4'd7, RB_FAULT_DESC));
  rb_queue(AC_VO, rb_frame(700, 4'd7));
  rb_queue(AC_VO, rb_frame(800, 4'd6));
  write_info($sformatf("fill %0d burst_first %0d hold_cycles %0d", FILL, first_burst, HOLD_CYC));
  progress("burst of eight with two failed descriptors and one chain too long");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));

  // Take the three that fit, hold the ring full, then consume everything
  rb_take(FILL + 3, 1'b0, 1000000, "completions until the ring is full", 400000);
  repeat (HOLD_CYC) @(posedge clk);
  write_info($sformatf("release_cycle %0d", cycle));
  progress("host hands the completion ring back");
  rb_give_back();
  rb_take(rb_frames, 1'b1, 1000000, "burst completions", 400000);
  rb_finish(AC_VO);
endtask

// Twelve frames of mixed length against a 300 us TXOP limit, one longer than the limit alone
task automatic test_ring_burst_txop_split();
  int unsigned lengths[12];
  phy_rate_t rate;
  lengths = '{200, 200, 1500, 2304, 200, 700, 200, 200, 1000, 200, 700, 1500};
  rate = vht_rate(4, 1, BW_40, 1'b0, 1'b0);
  watchdog_cycles = 2000000;
  rb_setup("ring_burst_txop_split", rate, 5, AC_VO, 300, 8'd7);
  rb_lose('{});
  for (int i = 0; i < 12; i++) rb_queue(AC_VO, rb_frame(lengths[i], 4'd6));
  progress("twelve frames on AC_VO at MCS 4, TXOP limit 300 us");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  rb_take(rb_frames, 1'b1, 1500000, "AC_VO completions", 400000);
  rb_finish(AC_VO);
endtask

// Group and no-ack frames among acknowledged ones, behind one doorbell
task automatic test_ring_burst_group_mix();
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 2000000;
  rb_setup("ring_burst_group_mix", rate, 5, AC_VO, 1504, 8'd7);
  rb_lose('{8});
  rb_queue(AC_VO, rb_frame(600, 4'd6));
  rb_queue(AC_VO, rb_frame(300, 4'd6));
  rb_queue(AC_VO, rb_frame(500, 4'd7, RB_FAULT_NONE, 1'b1));
  rb_queue(AC_VO, rb_frame(900, 4'd6));
  rb_queue(AC_VO, rb_frame(400, 4'd6, RB_FAULT_NONE, 1'b0, 1'b1));
  rb_queue(AC_VO, rb_frame(700, 4'd6));
  rb_queue(AC_VO, rb_frame(200, 4'd7, RB_FAULT_NONE, 1'b1));
  rb_queue(AC_VO, rb_frame(250, 4'd7, RB_FAULT_NONE, 1'b1));
  rb_queue(AC_VO, rb_frame(1000, 4'd6));
  rb_queue(AC_VO, rb_frame(350, 4'd6));
  progress("ten frames on AC_VO, three group and one no-ack, the ACK of PSDU 8 lost");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  rb_take(rb_frames, 1'b1, 1500000, "AC_VO completions", 400000);
  rb_finish(AC_VO);
endtask

// Group frames whose data did not go out: a failed buffer read and data held late
task automatic test_ring_group_empty();
  phy_rate_t rate;
  longint deadline;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 3000000;
  rb_setup("ring_group_empty", rate, 5, AC_VO, 1504, 8'd7);
  rb_lose('{});
  rb_queue(AC_VO, rb_frame(600, 4'd6));
  rb_queue(AC_VO, rb_frame(500, 4'd7, RB_FAULT_BUF, 1'b1));
  rb_queue(AC_VO, rb_frame(300, 4'd6));
  rb_queue(AC_VO, rb_frame(2000, 4'd7, RB_FAULT_SLOW, 1'b1));
  rb_queue(AC_VO, rb_frame(400, 4'd6));
  progress("group frames on AC_VO: one buffer read answers SLVERR, one buffer comes late");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));

  // Answer the failed buffer again once it went out empty or was completed
  deadline = cycle + 600000;
  while (u_mem.error_bursts_at(rb_buffer(AC_VO, 1)) == 0 && cycle < deadline) begin
    repeat (64) @(posedge clk);
  end
  repeat (200 * CYC_PER_US) @(posedge clk);
  u_mem.clear_read_errors();
  write_info($sformatf("buffer_fixed_cycle %0d", cycle));
  progress("the failed buffer reads correctly from now on");
  rb_take(rb_frames, 1'b1, 1500000, "AC_VO completions", 600000);
  rb_finish(AC_VO);
endtask

// A protected burst on AC_VO whose pairwise slot is rewritten while the third frame waits
// for its lost ACK and the frames behind it are staged
task automatic test_ring_burst_key_write();
  int unsigned lengths[8];
  phy_rate_t rate;
  keys_slot_t entry;
  keys_slot_t fresh;
  int unsigned slot;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  lengths = '{700, 400, 900, 300, 1200, 500, 800, 600};
  watchdog_cycles = 3000000;
  rb_setup("ring_burst_key_write", rate, 5, AC_VO, 1504, 8'd7);
  crypto_clear_files();
  write_info($sformatf("station %0d stations %0d", RB_STATION, STATIONS));
  slot = crypto_pairwise_slot(RB_STATION, 2'd0);
  crypto_key_write(slot, CRYPTO_CCMP, 48'd1000, 1'b1, entry);
  rb_lose('{2});
  for (int i = 0; i < 8; i++) rb_queue(AC_VO, rb_frame(lengths[i], 4'd6));
  progress("eight CCMP-128 frames on AC_VO, the ACK of PSDU 2 lost");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));

  // Rewrite the slot once the third frame has left the air
  wait (u_phy.psdus_sent >= 3);
  write_info($sformatf("rekey_start %0d", cycle));
  crypto_key_write(slot, CRYPTO_CCMP, 48'd9000, 1'b1, fresh);
  write_info($sformatf("rekey %0d", cycle));
  rb_take(rb_frames, 1'b1, 2000000, "AC_VO completions", 600000);
  rb_finish(AC_VO);
endtask

// Protected non-HT frames staged on AC_VO behind a busy medium, their pairwise and group
// slots rewritten before the medium frees, the group slot to GCMP-256
task automatic test_ring_nonht_rekey();
  phy_rate_t rate;
  keys_slot_t entry;
  keys_slot_t fresh;
  int unsigned pairwise;
  int unsigned group;
  rate = nonht_rate(4'd4);
  watchdog_cycles = 3000000;
  rb_setup("ring_nonht_rekey", rate, 5, AC_VO, 1504, 8'd7);
  crypto_clear_files();
  write_info($sformatf("station %0d stations %0d", RB_STATION, STATIONS));
  pairwise = crypto_pairwise_slot(RB_STATION, 2'd0);
  group = crypto_group_slot(2'd0);
  crypto_key_write(pairwise, CRYPTO_CCMP, 48'd1000, 1'b1, entry);
  crypto_key_write(group, CRYPTO_CCMP, 48'd3000, 1'b1, entry);
  rb_lose('{});
  rb_queue(AC_VO, rb_frame(300, 4'd6));
  rb_queue(AC_VO, rb_frame(500, 4'd6));
  rb_queue(AC_VO, rb_frame(200, 4'd7, RB_FAULT_NONE, 1'b1));
  rb_queue(AC_VO, rb_frame(400, 4'd6));

  // Stage the frames while the medium is busy
  u_phy.cca_external = 1;
  progress("medium busy, four CCMP-128 frames at 24 Mb/s on AC_VO");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  repeat (400 * CYC_PER_US) @(posedge clk);
  if (u_phy.psdus_sent != 0) fail("PSDU sent while the medium was busy");

  // Rewrite both slots under the staged frames, then free the medium
  write_info($sformatf("rekey_start %0d", cycle));
  crypto_key_write(pairwise, CRYPTO_CCMP, 48'd7000, 1'b1, fresh);
  crypto_key_write(group, CRYPTO_GCMP, 48'd5000, 1'b1, fresh);
  write_info($sformatf("rekey %0d", cycle));
  repeat (20 * CYC_PER_US) @(posedge clk);
  u_phy.cca_external = 0;
  progress("medium idle after the key writes");
  rb_take(rb_frames, 1'b1, 2000000, "AC_VO completions", 600000);
  rb_finish(AC_VO);
endtask

// Frame lifetime of a category ring, written to its register while the ring runs
task automatic rb_ring_lifetime(input int unsigned ring, input int unsigned lifetime_us);
  ring_lifetime_setup(ac_e'(ring), 16'(lifetime_us));
endtask

function automatic void rb_phase(input int unsigned phase);
  write_info($sformatf("phase %0d %0d %0d phase_end", phase, cycle, rb_frames));
endfunction

// Frames that wait past the AC_VO ring's lifetime behind a busy medium and behind a silent
// peer, with frames inside their lifetime before and after
task automatic test_ring_lifetime();
  localparam int unsigned LIFETIME_US = 1000;
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 4000000;
  rb_setup("ring_lifetime", rate, 5, AC_VO, 1504, 8'd15);
  rb_ring_lifetime(AC_VO, LIFETIME_US);
  rb_lose('{});
  write_info($sformatf("lifetime_us %0d sweep_cyc %0d", LIFETIME_US, SMALL_BUILD ? 2000 : 17000));
  read_watch_base = rb_ring_base(AC_VO);
  read_watch_slots = 1 << RB_RING_EXP;
  read_first_cycle.delete();
  read_watch_on = 1'b1;

  // Three frames behind a medium busy for 2,500 us
  rb_phase(1);
  u_phy.cca_external = 1;
  for (int i = 0; i < 3; i++) rb_queue(AC_VO, rb_frame(400 + 100 * i, 4'd6));
  progress("medium busy for 2,500 us, three frames on AC_VO with a lifetime of 1,000 us");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  repeat (2500 * CYC_PER_US) @(posedge clk);
  if (u_phy.psdus_sent != 0) fail("PSDU sent while the medium was busy");
  u_phy.cca_external = 0;
  rb_take(rb_frames, 1'b1, 600000, "frames past their lifetime", 300000);

  // Three frames that go out inside their lifetime
  rb_phase(2);
  for (int i = 0; i < 3; i++) rb_queue(AC_VO, rb_frame(500, 4'd6));
  progress("three frames with the medium idle");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  rb_take(rb_frames, 1'b1, 600000, "frames inside their lifetime", 300000);

  // Two frames to a peer that stops answering, at a retry limit of 15
  rb_phase(3);
  u_phy.peer_answers = 1'b0;
  for (int i = 0; i < 2; i++) rb_queue(AC_VO, rb_frame(300, 4'd6));
  progress("two frames to a silent peer, retry limit 15");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  rb_take(rb_frames, 1'b1, 2000000, "frames retried past their lifetime", 800000);
  u_phy.peer_answers = 1'b1;

  // Two more once the peer answers again
  rb_phase(4);
  for (int i = 0; i < 2; i++) rb_queue(AC_VO, rb_frame(600, 4'd7));
  progress("two frames once the peer answers again");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  rb_take(rb_frames, 1'b1, 600000, "last frames", 300000);
  read_watch_on = 1'b0;
  dump_first_reads("desc_reads.txt");
  rb_finish(AC_VO);
endtask

// The host disables the AC_VO ring entry while the third frame of a burst waits for its ACK,
// then enables the ring at a new base with three new frames
task automatic test_ring_burst_ring_write();
  ring_entry_t entry;
  int unsigned old_frames;
  phy_rate_t rate;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 3000000;
  rb_setup("ring_burst_ring_write", rate, 5, AC_VO, 1504, 8'd7);
  rb_lose('{});
  for (int i = 0; i < 8; i++) rb_queue(AC_VO, rb_frame(800, 4'd6));
  old_frames = rb_frames;
  progress("eight frames on AC_VO");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));

  // Disable the ring once the third frame has left the air
  wait (u_phy.psdus_sent >= 3);
  write_info($sformatf("disable_start %0d", cycle));
  entry = '0;
  entry.base = rb_ring_base(AC_VO);
  entry.size_exp = 4'(RB_RING_EXP);
  table_write(TBL_RING, AC_VO, 128'(entry));
  write_info($sformatf("disable %0d", cycle));
  progress("AC_VO ring entry written with valid clear");
  repeat (300 * CYC_PER_US) @(posedge clk);

  // Enable it at a new base, which restarts its indices at zero
  rb_slots[AC_VO] = 0;
  write_info($sformatf("enable_start %0d first_new %0d", cycle, old_frames));
  entry.valid = 1'b1;
  entry.base = rb_ring_base(AC_VO) + 'h2000;
  table_write(TBL_RING, AC_VO, 128'(entry));
  write_info($sformatf("enable %0d", cycle));
  for (int i = 0; i < 3; i++) begin
    tx_desc_t desc;
    logic [31:0] cookie;
    int fd;
    cookie = 32'hA600_0000 + 32'(i);
    desc = make_desc(RB_STATION, 4'd6, rb_buffer(AC_VO, 128 + i), 500, cookie, 1'b0);
    write_desc(rb_ring_base(AC_VO) + 'h2000, RB_RING_EXP, i, desc);
    fd = $fopen({out_dir, "/ring_frames.txt"}, "a");
    $fwrite(fd, "FRAME %0d %h %0d %0d 1 6 0 0 0 %0d 500 ", rb_frames, cookie, AC_VO, i, RB_STATION);
    for (int k = 0; k < 500; k++) $fwrite(fd, "%02h", u_mem.peek_byte(desc.buf_addr + k));
    $fwrite(fd, "\n");
    $fclose(fd);
    rb_frames++;
  end
  rb_slots[AC_VO] = 3;
  progress("AC_VO ring enabled at a new base with three frames");
  reg_write(ring_host_reg(AC_VO), 32'd3);
  repeat (1500 * CYC_PER_US) @(posedge clk);
  rb_take(rb_cpl_taken, 1'b1, 1000, "completions");
  begin
    int unsigned seen;
    seen = rb_cpl_taken;
    forever begin
      tx_cpl_t cpl;
      cpl = peek128(TX_CPL_BASE + 16 * (seen % (1 << rb_cpl_exp)));
      if (cpl.phase != (((seen >> rb_cpl_exp) % 2) == 0)) break;
      seen++;
    end
    rb_take(seen, 1'b1, 1000, "completions written");
  end
  rb_finish(AC_VO);
endtask
