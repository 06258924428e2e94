// Category ring rules: RTS failures, a full completion ring, key writes and refetch errors

localparam logic [15:0] RR_REG_CNT_RETRY = 16'h0514;
localparam logic [15:0] RR_REG_CNT_RTS_FAIL_VO = 16'h0620 + 16'(4 * AC_VO);
localparam logic [47:0] RR_SILENT_ADDR = 48'h05_00_00_00_11_02;
localparam int unsigned RR_SILENT_STATION = 2;

// Log the retry and RTS failure counters for the checker
task automatic rr_log_counters();
  logic [31:0] retries;
  logic [31:0] rts_fail;
  reg_read(RR_REG_CNT_RETRY, retries);
  reg_read(RR_REG_CNT_RTS_FAIL_VO, rts_fail);
  write_info($sformatf("cnt_retry %0d cnt_rts_fail %0d", retries, rts_fail));
  progress($sformatf("CNT_RETRY %0d, CNT_RTS_FAIL(AC_VO) %0d", retries, rts_fail));
endtask

// AC_VO frames with RTS to two stations, the second of which never answers an RTS, so its
// frames reach the short limit while frames to the first wait behind them
task automatic test_ring_rts_fail();
  int unsigned lengths[7];
  bit silent[7];
  phy_rate_t rate;
  lengths = '{600, 500, 700, 400, 800, 300, 500};
  silent = '{0, 1, 0, 0, 0, 1, 0};
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 2000000;
  rb_setup("ring_rts_fail", rate, 5, AC_VO, 1504, 8'd4);
  station_setup(RR_SILENT_STATION, RR_SILENT_ADDR, rate, MAX_MPDU_11454, 1'b0);
  reg_write(REG_RTS_THRESHOLD, 32'd200);
  write_info($sformatf("silent_station %0d silent_addr %h rts_threshold 200", RR_SILENT_STATION,
                       RR_SILENT_ADDR));
  rb_lose('{});
  for (int i = 0; i < 7; i++) begin
    rb_queue(AC_VO, rb_frame(lengths[i], 4'd6), silent[i] ? RR_SILENT_STATION : RB_STATION);
  end
  progress("seven frames on AC_VO with RTS, frames 1 and 5 to a station that sends no CTS");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  rb_take(rb_frames, 1'b1, 1500000, "AC_VO completions", 500000);
  rr_log_counters();
  rb_finish(AC_VO);
endtask

// AC_VO and AC_VI frames while the host keeps the eight-entry completion ring full, with lost
// ACKs and a no-ack frame on AC_VO
task automatic test_ring_cpl_full_retry();
  localparam longint HOLD_CYC = 200 * CYC_PER_US;
  localparam int unsigned VO_FRAMES = 12;
  localparam int unsigned VI_FRAMES = 4;
  int unsigned lengths[VO_FRAMES];
  phy_rate_t rate;
  logic [31:0] vi_index;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  lengths = '{300, 500, 400, 600, 300, 700, 400, 500, 300, 600, 400, 500};
  watchdog_cycles = 2000000;
  rb_setup("ring_cpl_full_retry", rate, 3, AC_VO, 1504, 8'd7);
  ring_setup(AC_VI, rb_ring_base(AC_VI), RB_RING_EXP);
  rb_lose('{});

  // Frame 7 is no-ack, and the ACKs of frames 5, 8 and 9 are lost once each
  u_phy.lost_ack_keys = '{4096 * 6 + 5, 4096 * 6 + 8, 4096 * 6 + 9};
  write_info("lost_ack_sns 5 8 9 lost_ack_tid 6 no_ack_frame 7");
  for (int i = 0; i < VO_FRAMES; i++) begin
    rb_queue(AC_VO, rb_frame(lengths[i], 4'd6, RB_FAULT_NONE, 1'b0, i == 7));
  end
  for (int i = 0; i < VI_FRAMES; i++) rb_queue(AC_VI, rb_frame(800, 4'd5));
  progress("twelve AC_VO and four AC_VI frames, completion ring of eight entries");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  reg_write(ring_host_reg(AC_VI), 32'(rb_slots[AC_VI]));

  // Take eight completions without handing a slot back, then hold the ring full
  rb_take(1 << rb_cpl_exp, 1'b0, 1000000, "completions until the ring is full", 400000);
  write_info($sformatf("full_cycle %0d", cycle));
  repeat (HOLD_CYC) @(posedge clk);
  write_info($sformatf("release_cycle %0d", cycle));
  progress("host hands the completion ring back");
  rb_give_back();
  rb_take(rb_frames, 1'b1, 1000000, "remaining completions", 400000);
  reg_read(ring_host_reg(AC_VI) + 16'd4, vi_index);
  write_info($sformatf("vi_hw_index %0d vi_slots %0d", vi_index[15:0], rb_slots[AC_VI]));
  rr_log_counters();
  rb_finish(AC_VO);
endtask

// A protected AC_VO burst whose pairwise slot is rewritten while the second frame is on air
// and the third is staged behind it
task automatic test_ring_rekey_staged();
  int unsigned lengths[6];
  phy_rate_t rate;
  keys_slot_t entry;
  keys_slot_t fresh;
  int unsigned slot;
  longint on_air;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  lengths = '{1500, 2000, 1800, 1200, 1600, 1000};
  watchdog_cycles = 2000000;
  rb_setup("ring_rekey_staged", rate, 5, AC_VO, 1504, 8'd7);
  crypto_clear_files();
  write_info($sformatf("station %0d stations %0d", RB_STATION, STATIONS));
  slot = crypto_pairwise_slot(RB_STATION, 2'd0);
  crypto_key_write(slot, CRYPTO_CCMP, 48'd1000, 1'b1, entry);
  rb_lose('{});
  for (int i = 0; i < 6; i++) rb_queue(AC_VO, rb_frame(lengths[i], 4'd6));
  progress("six CCMP-128 frames on AC_VO");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));

  // Rewrite the slot as soon as the PHY takes the second PSDU
  wait (u_phy.psdus_sent >= 1);
  @(posedge clk iff u_phy.tx_active);
  on_air = cycle;
  write_info($sformatf("rekey_start %0d rekey_psdu 1 staged_frame 2", cycle));
  crypto_key_write(slot, CRYPTO_CCMP, 48'd9000, 1'b1, fresh);
  write_info($sformatf("rekey %0d", cycle));
  progress($sformatf("slot written in %0d cycles while PSDU 1 is on air", cycle - on_air));
  rb_take(rb_frames, 1'b1, 1500000, "AC_VO completions", 500000);
  rr_log_counters();
  rb_finish(AC_VO);
endtask

// Fail every read of one ring slot once the block has read it the first time
task automatic rr_fail_after_first_read(input int unsigned frame, input int unsigned slot);
  logic [AXI_ADDR_W-1:0] addr;
  addr = rb_ring_base(AC_VO) + AXI_ADDR_W'(32 * slot);
  wait (read_first_cycle.exists(slot));
  repeat (256) @(posedge clk);
  u_mem.add_read_error(addr, addr + 31, AXI_RESP_SLVERR);
  write_info($sformatf("refetch_error %0d %0d %0d refetch_error_end", frame, slot, cycle));
  progress($sformatf("descriptor of frame %0d answers SLVERR from now on", frame));
endtask

// Group frames on AC_VO, each followed by a frame whose descriptor fails when it is read again
task automatic test_ring_group_refetch();
  phy_rate_t rate;
  int unsigned errors_at[2];
  rate = vht_rate(4, 1, BW_40, 1'b0, 1'b0);
  watchdog_cycles = 2000000;
  rb_setup("ring_group_refetch", rate, 5, AC_VO, 1504, 8'd3);
  rb_lose('{});
  read_watch_base = rb_ring_base(AC_VO);
  read_watch_slots = 1 << RB_RING_EXP;
  read_first_cycle.delete();
  read_watch_on = 1'b1;
  rb_queue(AC_VO, rb_frame(400, 4'd6));
  rb_queue(AC_VO, rb_frame(1000, 4'd7, RB_FAULT_NONE, 1'b1));
  rb_queue(AC_VO, rb_frame(400, 4'd5));
  rb_queue(AC_VO, rb_frame(400, 4'd6));
  rb_queue(AC_VO, rb_frame(1000, 4'd7, RB_FAULT_NONE, 1'b1));
  rb_queue(AC_VO, rb_frame(400, 4'd5));
  rb_queue(AC_VO, rb_frame(400, 4'd6));
  progress("seven frames on AC_VO, frames 2 and 5 fail every read after their first");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  fork
    rr_fail_after_first_read(2, 2);
    rr_fail_after_first_read(5, 5);
  join_none
  rb_take(rb_frames, 1'b1, 1500000, "AC_VO completions", 500000);
  errors_at[0] = u_mem.error_bursts_at(rb_ring_base(AC_VO) + 32 * 2);
  errors_at[1] = u_mem.error_bursts_at(rb_ring_base(AC_VO) + 32 * 5);
  write_info($sformatf("error_reads %0d %0d error_reads_end", errors_at[0], errors_at[1]));
  progress($sformatf("reads answered SLVERR: %0d on frame 2, %0d on frame 5", errors_at[0],
                     errors_at[1]));
  read_watch_on = 1'b0;
  dump_first_reads("desc_reads.txt");
  rb_finish(AC_VO);
endtask
