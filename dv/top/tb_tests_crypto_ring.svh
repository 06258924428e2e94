// Crypto tests: category ring frames and key writes

// A protected group frame staged on AC_BE behind a busy medium, its group slot rewritten with the
// cipher given before it goes on air, and two more frames queued behind it on the same ring. A
// non-HT station rate sends the frames as non-HT PPDUs.
task automatic test_crypto_group_rekey(input logic cipher, input bit nonht = 1'b0);
  localparam int unsigned FRAMES = 3;
  localparam logic [1:0] GROUP_KEY_ID = 2'd2;
  localparam logic [15:0] CNT_LATE_START = 16'h052C;
  localparam logic [15:0] CNT_TXOP_WON_BE = 16'h0604;
  phy_rate_t rate;
  keys_slot_t entry;
  keys_slot_t fresh;
  int unsigned slot;
  logic [31:0] late_starts;
  logic [31:0] txops_won;
  logic [AXI_ADDR_W-1:0] staged_buf;
  longint unsigned staged_read;
  rate = nonht ? nonht_rate(4'd4) : vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 4000000;
  apply_reset($urandom_range(40, 8));
  crypto_clear_files();
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  crypto_station_setup(rate, MAX_MPDU_3895, 1'b0, 1'b0);
  ring_setup(int'(AC_BE), crypto_ring_base(int'(AC_BE)), CRYPTO_RING_SIZE_EXP);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, CRYPTO_RING_SIZE_EXP);
  crypto_log("tx_msdus.txt", $sformatf("INFO mac %h peer %h tid 0 ssn 0 rate %h", u_phy.mac_addr,
                                       u_phy.peer_addr, rate));
  write_info($sformatf("station %0d stations %0d group_key_id %0d", CRYPTO_STATION, STATIONS,
                       GROUP_KEY_ID));
  slot = crypto_group_slot(GROUP_KEY_ID);
  crypto_key_write(slot, CRYPTO_CCMP, 48'd77, 1'b1, entry);
  crypto_queue_msdus(int'(AC_BE), 0, FRAMES, 100, 900, 1'b0, 4'd0, 1'b1, GROUP_KEY_ID);

  // Stage the first frame behind a busy medium
  u_phy.cca_external = 1;
  progress($sformatf("medium busy, queue %0d group frames on AC_BE under group slot %0d", FRAMES,
                     slot));
  reg_write(ring_host_reg(AC_BE), 32'(FRAMES));

  // Note when the first frame's buffer is read, which stages it
  staged_buf = TX_BUF_BASE + AXI_ADDR_W'(int'(AC_BE) * 1024) * 'h1000;
  staged_read = 0;
  repeat (400 * CYC_PER_US) begin
    @(negedge clk);
    if (staged_read == 0 && mac_mem_ar_valid && mem_mac_ar_ready &&
        mac_mem_ar.addr >= staged_buf && mac_mem_ar.addr < staged_buf + 'h1000) begin
      staged_read = cycle;
    end
  end
  if (u_phy.psdus_sent != 0) fail("PSDU sent while the medium was busy");
  write_info($sformatf("staged_read %0d", staged_read));
  progress($sformatf("first frame's buffer read at cycle %0d", staged_read));

  // Rewrite the group slot under the staged frame
  crypto_key_write(slot, cipher, 48'd5000, 1'b1, fresh);
  write_info($sformatf("rekey %0d", cycle));
  repeat (20 * CYC_PER_US) @(posedge clk);
  u_phy.cca_external = 0;
  progress("medium idle after the key write");
  crypto_wait_tx_msdus(FRAMES, 2000000, 1000000);
  progress($sformatf("%0d PSDUs sent", u_phy.psdus_sent));

  // Every frame took one PN of the new key
  fresh.tx_pn = 48'd5000 + 48'(FRAMES);
  fresh.key_gen = 4'd2;
  keys_check_slot(fresh, "after the group frames");

  // Record what channel access counted for the frames
  reg_read(CNT_LATE_START, late_starts);
  reg_read(CNT_TXOP_WON_BE, txops_won);
  write_info($sformatf("late_starts %0d txops_won %0d", late_starts, txops_won));
  progress($sformatf("CNT_LATE_START %0d, CNT_TXOP_WON(AC_BE) %0d", late_starts, txops_won));
endtask
