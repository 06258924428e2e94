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

// AC_VO frames with RTS to two stations: the second frame goes to a station that never answers
// an RTS and reaches the short limit while three frames to the other station wait behind it
task automatic test_ring_rts_fail();
  int unsigned lengths[5];
  phy_rate_t rate;
  lengths = '{500, 600, 700, 400, 800};
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 2000000;
  rb_setup("ring_rts_fail", rate, 5, AC_VO, 1504, 8'd3);
  station_setup(RR_SILENT_STATION, RR_SILENT_ADDR, rate, MAX_MPDU_11454, 1'b0);
  reg_write(REG_RTS_THRESHOLD, 32'd200);
  write_info($sformatf("silent_station %0d silent_addr %h rts_threshold 200", RR_SILENT_STATION,
                       RR_SILENT_ADDR));
  rb_lose('{});
  for (int i = 0; i < 5; i++) begin
    rb_queue(AC_VO, rb_frame(lengths[i], 4'd6), i == 1 ? RR_SILENT_STATION : RB_STATION);
  end
  progress("five frames on AC_VO with RTS, the second to a station that sends no CTS");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  rb_take(rb_frames, 1'b1, 1000000, "AC_VO completions", 400000);
  rr_log_counters();
  rb_finish(AC_VO);
endtask

// AC_VO and AC_VI frames while the host keeps the four-entry completion ring full, with lost
// ACKs and a no-ack frame on AC_VO
task automatic test_ring_cpl_full_retry();
  localparam longint HOLD_CYC = 150 * CYC_PER_US;
  localparam int unsigned VO_FRAMES = 6;
  localparam int unsigned VI_FRAMES = 1;
  int unsigned lengths[VO_FRAMES];
  phy_rate_t rate;
  logic [31:0] vi_index;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  lengths = '{300, 500, 400, 600, 300, 700};
  watchdog_cycles = 2000000;
  rb_setup("ring_cpl_full_retry", rate, 2, AC_VO, 1504, 8'd7);
  ring_setup(AC_VI, rb_ring_base(AC_VI), RB_RING_EXP);
  rb_lose('{});

  // Frame 3 is no-ack, and the ACK of frame 4 is lost once
  u_phy.lost_ack_keys = '{4096 * 6 + 4};
  write_info("lost_ack_sns 4 lost_ack_tid 6 no_ack_frame 3");
  for (int i = 0; i < VO_FRAMES; i++) begin
    rb_queue(AC_VO, rb_frame(lengths[i], 4'd6, RB_FAULT_NONE, 1'b0, i == 3));
  end
  for (int i = 0; i < VI_FRAMES; i++) rb_queue(AC_VI, rb_frame(800, 4'd5));
  progress("six AC_VO frames and one AC_VI frame, completion ring of four entries");
  reg_write(ring_host_reg(AC_VI), 32'(rb_slots[AC_VI]));
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));

  // Take four completions without handing a slot back, then hold the ring full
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

// A protected AC_VO burst at one PPDU per TXOP whose pairwise slot is rewritten after the ACK
// of the second frame, while the third, staged as the second waited for that ACK, waits for the
// medium
task automatic test_ring_rekey_staged();
  localparam longint BUSY_CYC = 60 * CYC_PER_US;
  int unsigned lengths[6];
  phy_rate_t rate;
  keys_slot_t entry;
  keys_slot_t fresh;
  int unsigned slot;
  longint acked;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  lengths = '{1500, 2000, 1800, 1200, 1600, 1000};
  watchdog_cycles = 2000000;
  rb_setup("ring_rekey_staged", rate, 5, AC_VO, 0, 8'd7);
  crypto_clear_files();
  write_info($sformatf("station %0d stations %0d", RB_STATION, STATIONS));
  slot = crypto_pairwise_slot(RB_STATION, 2'd0);
  crypto_key_write(slot, CRYPTO_CCMP, 48'd1000, 1'b1, entry);
  rb_lose('{});
  for (int i = 0; i < 6; i++) rb_queue(AC_VO, rb_frame(lengths[i], 4'd6));
  progress("six CCMP-128 frames on AC_VO, one PPDU per TXOP");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));

  // Hold the medium busy from the end of the second frame's ACK and rewrite the slot
  wait (u_phy.psdus_sent >= 2);
  @(posedge clk iff phy_mac_rxend);
  u_phy.cca_external = 1;
  acked = cycle;
  write_info($sformatf("rekey_start %0d rekey_psdu 1 staged_frame 2", cycle));
  crypto_key_write(slot, CRYPTO_CCMP, 48'd9000, 1'b1, fresh);
  write_info($sformatf("rekey %0d", cycle));
  progress($sformatf("slot written %0d cycles after the ACK of PSDU 1, medium busy", cycle - acked));
  while (cycle < acked + BUSY_CYC) @(posedge clk);
  u_phy.cca_external = 0;
  rb_take(rb_frames, 1'b1, 1500000, "AC_VO completions", 500000);
  rr_log_counters();
  rb_finish(AC_VO);
endtask

// Reads of the AC_VO descriptors that answer SLVERR, logged for the checker
int unsigned rr_error_frames[int unsigned];

always @(posedge clk) begin
  if (mac_mem_ar_valid && mem_mac_ar_ready) begin
    foreach (rr_error_frames[slot]) begin
      logic [AXI_ADDR_W-1:0] addr;
      addr = rb_ring_base(AC_VO) + AXI_ADDR_W'(32 * slot);
      if (mac_mem_ar.addr <= addr + 31 &&
          mac_mem_ar.addr + 16 * (AXI_ADDR_W'(mac_mem_ar.len) + 1) > addr) begin
        write_info($sformatf("error_read %0d %0d", rr_error_frames[slot], cycle));
      end
    end
  end
end

// Fail every read of one ring slot from the request or the end of one PSDU on
task automatic rr_fail_from(input int unsigned frame, input int unsigned slot,
                            input int unsigned psdu, input bit at_end);
  logic [AXI_ADDR_W-1:0] addr;
  addr = rb_ring_base(AC_VO) + AXI_ADDR_W'(32 * slot);
  if (at_end) wait (u_phy.psdus_sent > psdu);
  else wait (u_phy.psdus_sent == psdu && u_phy.tx_active);
  u_mem.add_read_error(addr, addr + 31, AXI_RESP_SLVERR);
  rr_error_frames[slot] = frame;
  write_info($sformatf("refetch_error %0d %0d %0d refetch_error_end", frame, slot, cycle));
  progress($sformatf("descriptor of frame %0d answers SLVERR from %s of PSDU %0d on", frame,
                     at_end ? "the end" : "the request", psdu));
endtask

// Two rounds of a frame whose first ACK is lost, a group frame and a frame whose descriptor
// answers SLVERR from a moment near the group frame on, then a last frame
task automatic test_ring_group_refetch();
  phy_rate_t rate;
  int unsigned errors_at[2];
  rate = vht_rate(4, 1, BW_40, 1'b0, 1'b0);
  watchdog_cycles = 2000000;
  rb_setup("ring_group_refetch", rate, 5, AC_VO, 1504, 8'd3);
  rr_error_frames.delete();
  rb_lose('{});
  read_watch_base = rb_ring_base(AC_VO);
  read_watch_slots = 1 << RB_RING_EXP;
  read_first_cycle.delete();
  read_watch_on = 1'b1;
  u_phy.lost_ack_keys = '{4096 * 6 + 0, 4096 * 6 + 1};
  write_info("lost_ack_sns 0 1 lost_ack_tid 6");
  for (int round = 0; round < 2; round++) begin
    rb_queue(AC_VO, rb_frame(300, 4'd6));
    rb_queue(AC_VO, rb_frame(800, 4'd7, RB_FAULT_NONE, 1'b1));
    rb_queue(AC_VO, rb_frame(300, 4'd5));
  end
  rb_queue(AC_VO, rb_frame(300, 4'd6));
  progress("seven frames on AC_VO, frames 2 and 5 answer SLVERR from near the group frames on");
  reg_write(ring_host_reg(AC_VO), 32'(rb_slots[AC_VO]));
  fork
    rr_fail_from(2, 2, 0, 1'b1);
    rr_fail_from(5, 5, 5, 1'b0);
  join_none
  rb_take(rb_frames, 1'b1, 1500000, "AC_VO completions", 500000);
  errors_at[0] = u_mem.error_bursts_at(rb_ring_base(AC_VO) + 32 * 2);
  errors_at[1] = u_mem.error_bursts_at(rb_ring_base(AC_VO) + 32 * 5);
  write_info($sformatf("error_reads %0d %0d error_reads_end", errors_at[0], errors_at[1]));
  progress($sformatf("reads answered SLVERR: %0d on frame 2, %0d on frame 5", errors_at[0],
                     errors_at[1]));
  read_watch_on = 1'b0;
  rr_error_frames.delete();
  dump_first_reads("desc_reads.txt");
  rb_finish(AC_VO);
endtask
