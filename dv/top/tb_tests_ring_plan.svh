// Category ring plans behind a drop and across a ring restart

localparam logic [1:0] RP_GROUP_KEY_ID = 2'd2;
localparam logic RP_PAIRWISE_KEY_ID = 1'b1;

// Write one frame's descriptors at a ring base, of a given kind and group key ID, and log it
// in the layout of rb_queue
task automatic rp_queue(input int unsigned ring, input logic [AXI_ADDR_W-1:0] base,
                        input rb_frame_t frame, input frame_kind_e kind = KIND_QOS_DATA,
                        input logic [1:0] key_id = 2'd0, input int unsigned buffer_first = 0);
  int fd;
  int unsigned slot;
  logic [31:0] cookie;
  if (!rb_slots.exists(ring)) rb_slots[ring] = 0;
  slot = rb_slots[ring];
  cookie = 32'hA500_0000 + 32'(ring << 12) + 32'(rb_frames);
  fd = $fopen({out_dir, "/ring_frames.txt"}, "a");
  $fwrite(fd, "FRAME %0d %h %0d %0d %0d %0d %0d %0d %0d %0d %0d ", rb_frames, cookie, ring, slot,
          frame.descs, frame.tid, frame.group, frame.no_ack, frame.fault, RB_STATION,
          frame.length);
  for (int k = 0; k < int'(frame.descs); k++) begin
    tx_desc_t desc;
    logic [AXI_ADDR_W-1:0] buffer;
    buffer = rb_buffer(ring, buffer_first + slot + k);
    desc = make_desc(RB_STATION, frame.tid, buffer, frame.length, cookie, 1'b0);
    desc.first = (k == 0);
    desc.last = (k == int'(frame.descs) - 1);
    desc.no_ack = frame.no_ack;
    desc.kind = kind;
    if (kind == KIND_MGMT) desc.mgmt_subtype = 4'd1;
    if (frame.group) begin
      desc.group = 1'b1;
      desc.da = 48'hFF_FF_FF_FF_FF_FF;
      desc.key_id = key_id;
    end
    for (int i = 0; i < int'(frame.length); i++) begin
      u_mem.poke_byte(buffer + AXI_ADDR_W'(i), 8'(cookie[7:0] * 7 + k * 29 + i));
      $fwrite(fd, "%02h", 8'(cookie[7:0] * 7 + k * 29 + i));
    end
    write_desc(base, RB_RING_EXP, slot + k, desc);
  end
  $fwrite(fd, "\n");
  $fclose(fd);
  if (kind == KIND_MGMT) write_info($sformatf("mgmt_frame %0d", rb_frames));
  rb_slots[ring] = slot + frame.descs;
  rb_frames++;
endtask

// Drops too long for any PPDU on AC_VO, each followed by a protected frame of the other kind
task automatic test_ring_drop_key_mix();
  localparam int unsigned LONG_DESCS = 6;
  localparam int unsigned LONG_LEN = 2000;
  phy_rate_t rate;
  keys_slot_t entry;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 2000000;
  rb_setup("ring_drop_key_mix", rate, 5, AC_VO, 1504, 8'd7);
  crypto_station_setup(rate, MAX_MPDU_11454, 1'b0, RP_PAIRWISE_KEY_ID);
  crypto_clear_files();
  write_info($sformatf("station %0d stations %0d tx_key_id %0d group_key_id %0d", RB_STATION,
                       STATIONS, RP_PAIRWISE_KEY_ID, RP_GROUP_KEY_ID));
  crypto_key_write(crypto_pairwise_slot(RB_STATION, 2'(RP_PAIRWISE_KEY_ID)), CRYPTO_CCMP,
                   48'd1000, 1'b1, entry);
  crypto_key_write(crypto_group_slot(RP_GROUP_KEY_ID), CRYPTO_CCMP, 48'd5000, 1'b1, entry);
  rb_lose('{});

  // Group drop, then unicast
  rp_queue(AC_VO, rb_ring_base(AC_VO),
           rb_frame(LONG_LEN, 4'd7, RB_FAULT_LONG, 1'b1, 1'b0, LONG_DESCS), KIND_QOS_DATA,
           RP_GROUP_KEY_ID);
  rp_queue(AC_VO, rb_ring_base(AC_VO), rb_frame(400, 4'd6));

  // Unicast drop, then group
  rp_queue(AC_VO, rb_ring_base(AC_VO),
           rb_frame(LONG_LEN, 4'd6, RB_FAULT_LONG, 1'b0, 1'b0, LONG_DESCS));
  rp_queue(AC_VO, rb_ring_base(AC_VO), rb_frame(300, 4'd7, RB_FAULT_NONE, 1'b1), KIND_QOS_DATA,
           RP_GROUP_KEY_ID);

  // Management drop, then unicast
  rp_queue(AC_VO, rb_ring_base(AC_VO),
           rb_frame(LONG_LEN, 4'd0, RB_FAULT_LONG, 1'b0, 1'b0, LONG_DESCS), KIND_MGMT);
  rp_queue(AC_VO, rb_ring_base(AC_VO), rb_frame(500, 4'd6));

  progress("six frames on AC_VO behind one doorbell, three too long for any PPDU");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  rb_take(rb_frames, 1'b1, 1000000, "AC_VO completions", 400000);
  rb_finish(AC_VO);
endtask

// Take completions one at a time until count of them name cookies from first_cookie on
task automatic rp_take_new(input logic [31:0] first_cookie, input int unsigned count,
                           input string what);
  int unsigned seen;
  seen = 0;
  while (seen < count) begin
    tx_cpl_t cpl;
    rb_take(rb_cpl_taken + 1, 1'b1, 400000, what);
    if (rb_cpl_taken == 0 || errors != 0) return;
    cpl = peek128(TX_CPL_BASE + 16 * ((rb_cpl_taken - 1) % (1 << rb_cpl_exp)));
    if (cpl.cookie >= first_cookie) seen++;
  end
  progress($sformatf("%s: %0d completions of new frames", what, count));
endtask

// A plan of AC_VO waits behind a drop while the completion ring is full, the ring entry is
// written with a new base, and eight frames go on the new ring before the ring is freed
task automatic test_ring_restart_waiting();
  localparam int unsigned CPL_EXP = 4;
  localparam int unsigned FILL_ROUND = 8;
  localparam int unsigned NEW_FRAMES = 8;
  localparam logic [AXI_ADDR_W-1:0] NEW_OFFSET = 'h2000;
  ring_entry_t ring_entry;
  phy_rate_t rate;
  int unsigned old_frames;
  int unsigned held_psdus;
  logic [31:0] first_cookie;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 2000000;
  rb_setup("ring_restart_waiting", rate, CPL_EXP, AC_VO, 1504, 8'd7);
  ring_setup(AC_BE, rb_ring_base(AC_BE), RB_RING_EXP);
  rb_lose('{});

  // Fill the completion ring with AC_BE chains too long for any PPDU, in two rounds that fit
  // the ring, and keep every entry
  for (int round = 0; round < 2; round++) begin
    for (int i = 0; i < int'(FILL_ROUND); i++) begin
      rb_queue(AC_BE, rb_frame(2304, 4'd0, RB_FAULT_LONG, 1'b0, 1'b0, 5));
    end
    reg_write(ring_host_reg(AC_BE), 32'(rb_slots[AC_BE]));
    rb_take(FILL_ROUND * (round + 1), 1'b0, 200000, "AC_BE drops", 100000);
  end
  progress("sixteen AC_BE drops fill the completion ring");

  // Queue a drop and two frames behind it from AC_VO slot 0, so the plan holding them waits
  // for room, and its slots are the ones the new ring fills
  write_info($sformatf("fill %0d", rb_frames));
  rb_queue(AC_VO, rb_frame(2000, 4'd6, RB_FAULT_LONG, 1'b0, 1'b0, 6));
  rb_queue(AC_VO, rb_frame(600, 4'd6));
  rb_queue(AC_VO, rb_frame(700, 4'd6));
  old_frames = rb_frames;
  held_psdus = u_phy.psdus_sent;
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  progress("a chain too long and two frames behind it, completion ring full");
  repeat (60 * CYC_PER_US) @(posedge clk);
  write_info($sformatf("held_psdus %0d psdus_at_restart %0d", held_psdus, u_phy.psdus_sent));

  // Restart the ring at a new base while its plan waits
  write_info($sformatf("restart_start %0d", cycle));
  ring_entry = '0;
  ring_entry.valid = 1'b1;
  ring_entry.base = rb_ring_base(AC_VO) + NEW_OFFSET;
  ring_entry.size_exp = 4'(RB_RING_EXP);
  table_write(TBL_RING, AC_VO, 128'(ring_entry));
  write_info($sformatf("restart %0d first_new %0d", cycle, old_frames));
  progress("AC_VO ring entry written at a new base");

  // Post eight frames at the new base
  rb_slots[AC_VO] = 0;
  first_cookie = 32'hA500_0000 + 32'(AC_VO << 12) + 32'(rb_frames);
  for (int i = 0; i < int'(NEW_FRAMES); i++) begin
    rp_queue(AC_VO, rb_ring_base(AC_VO) + NEW_OFFSET, rb_frame(200 + 50 * i, 4'd6),
             KIND_QOS_DATA, 2'd0, 128);
  end
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  progress("eight frames on the new ring");
  repeat (20 * CYC_PER_US) @(posedge clk);

  // Free the completion ring and take everything
  write_info($sformatf("release_cycle %0d", cycle));
  rb_give_back();
  rp_take_new(first_cookie, NEW_FRAMES, "completions after the release");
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
