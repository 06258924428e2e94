// Session retries across a key slot write

localparam int unsigned KEY_RETRY_FIRST = 4;
localparam int unsigned KEY_RETRY_SECOND = 4;
localparam int unsigned KEY_LATE_MSDUS = 4;
localparam int unsigned KEY_LATE_LEN = 300;
localparam int unsigned KEY_LATE_CYC = 150 * CYC_PER_US;
localparam int unsigned KEY_AIR_MSDUS = 8;
localparam int unsigned KEY_AIR_LEN = 1500;
localparam int unsigned KEY_AIR_LATE_CYC = 800 * CYC_PER_US;
localparam int unsigned KEY_AIR_REKEY_OCTET = 1600;

function automatic logic [AXI_ADDR_W-1:0] key_retry_buffer(input int unsigned index);
  return TX_BUF_BASE + AXI_ADDR_W'(4 * 1024 + index) * 'h1000;
endfunction

// CCMP-128 A-MPDUs whose block ack is lost, then their slot written with valid clear, once
// while the retry waits on a busy medium and once inside the response timeout
task automatic test_tx_key_invalid_retry();
  phy_rate_t   rate;
  keys_slot_t  entry;
  int unsigned slot;
  int unsigned sent_before;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 8000000;

  // AC_BE has no TXOP limit, so the retries cannot follow at SIFS
  crypto_tx_setup(rate, MAX_MPDU_3895, 1'b0, KEY_RETRY_FIRST, 12'd0, 4'd0);
  slot = crypto_pairwise_slot(CRYPTO_STATION, 2'd0);
  crypto_key_write(slot, CRYPTO_CCMP, 48'd1000, 1'b1, entry);
  crypto_queue_msdus(4, 0, KEY_RETRY_FIRST + KEY_RETRY_SECOND, 200, 1200, 1'b0, 4'd0);

  // Lose the block ack of the first A-MPDU, and SNs 1 and 2 at the peer so that a
  // BlockAckReq cannot acknowledge them
  u_phy.lost_response_psdus = '{u_phy.psdus_sent};
  u_phy.peer_drop_sns = '{1, 2};
  progress("first A-MPDU of SNs 0 to 3 under CCMP-128, its block ack and SNs 1 and 2 lost");
  reg_write(ring_host_reg(4), 32'(KEY_RETRY_FIRST));
  wait_psdus(1, 600000, "first A-MPDU");
  u_phy.cca_external = 1;
  sent_before = u_phy.psdus_sent;

  // Queue SNs 4 to 7 while the retry waits behind a busy medium
  progress("medium busy, queue SNs 4 to 7 while SNs 0 to 3 wait for retry");
  reg_write(ring_host_reg(4), 32'(KEY_RETRY_FIRST + KEY_RETRY_SECOND));
  repeat (400 * CYC_PER_US) @(posedge clk);
  if (u_phy.psdus_sent != sent_before) fail("PSDU sent while the medium was busy");

  // Clear valid in the slot under the waiting retries
  crypto_key_write(slot, CRYPTO_CCMP, 48'd5000, 1'b0, entry);
  write_info($sformatf("phase 1 first_psdu %0d rekey %0d", sent_before - 1, cycle));
  repeat (20 * CYC_PER_US) @(posedge clk);
  u_phy.cca_external = 0;
  progress("medium idle after the slot was written invalid");
  crypto_wait_tx_msdus(KEY_RETRY_FIRST + KEY_RETRY_SECOND, 4000000, 2000000);

  // Let a BlockAckReq that the drops made due go out, so the next PSDU is the A-MPDU
  do begin
    sent_before = u_phy.psdus_sent;
    repeat (500 * CYC_PER_US) @(posedge clk);
  end while (u_phy.psdus_sent != sent_before);

  // Make the slot valid again for SNs 8 to 11, and lose their block ack and SNs 9 and 10
  crypto_key_write(slot, CRYPTO_CCMP, 48'd9000, 1'b1, entry);
  crypto_queue_msdus(4, 8, KEY_RETRY_FIRST + 2, 200, 1200, 1'b0, 4'd0);
  u_phy.lost_response_psdus = '{u_phy.psdus_sent};
  u_phy.peer_drop_sns = '{9, 10};
  sent_before = u_phy.psdus_sent;
  progress("SNs 8 to 11 under a new key, their block ack and SNs 9 and 10 lost");
  reg_write(ring_host_reg(4), 32'(2 * KEY_RETRY_FIRST + KEY_RETRY_SECOND));
  wait_psdus(sent_before + 1, 600000, "A-MPDU of SNs 8 to 11");
  if (u_phy.tx_vector.rate.format != FMT_VHT) fail("the PSDU after the doorbell is not an A-MPDU");

  // Clear valid inside the response timeout, before any retry is planned
  crypto_key_write(slot, CRYPTO_CCMP, 48'd13000, 1'b0, entry);
  write_info($sformatf("phase 2 first_psdu %0d rekey %0d", sent_before, cycle));
  progress("slot written invalid in the response timeout, queue SNs 12 and 13");
  reg_write(ring_host_reg(4), 32'(2 * KEY_RETRY_FIRST + KEY_RETRY_SECOND + 2));
  crypto_wait_tx_msdus(2 * KEY_RETRY_FIRST + KEY_RETRY_SECOND + 2, 4000000, 2000000);
  progress($sformatf(
           "%0d PSDUs sent, %0d MPDUs good at the peer", u_phy.psdus_sent, u_phy.peer_mpdus_good));
endtask

// MPDUs planned plain and sent as zero-length delimiters, then their slot made valid, once
// after their PPDU and once while it is on air
task automatic test_tx_key_valid_late();
  phy_rate_t rate;
  keys_slot_t entry;
  int unsigned slot;
  int unsigned sent_before;
  int unsigned first_psdu;
  int unsigned octet_before;
  longint start;
  rate = vht_rate(7, 1, BW_80, 1'b0, 1'b0);
  watchdog_cycles = 5000000;
  crypto_tx_setup(rate, MAX_MPDU_3895, 1'b0, 8, 12'd0, 4'd0);
  slot = crypto_pairwise_slot(CRYPTO_STATION, 2'd0);
  crypto_queue_msdus(4, 0, KEY_LATE_MSDUS, KEY_LATE_LEN, KEY_LATE_LEN, 1'b0, 4'd0);

  // Hold the buffer reads of SNs 1 and 2 past the first PPDU
  u_mem.slow_lo = key_retry_buffer(1);
  u_mem.slow_hi = key_retry_buffer(3) - 1;
  u_mem.slow_latency = KEY_LATE_CYC;
  progress("four MSDUs with the pairwise slot empty, the buffers of SNs 1 and 2 late");
  reg_write(ring_host_reg(4), 32'(KEY_LATE_MSDUS));
  wait_psdus(1, 600000, "first A-MPDU");
  u_mem.slow_lo = '1;
  u_mem.slow_hi = '0;
  first_psdu = u_phy.psdus_sent - 1;

  // Keep the retries off the air once the block ack has started, until the key is in
  start = cycle;
  while (u_phy.responses_sent == 0 && cycle - start < 20000) @(posedge clk);
  repeat (200) @(posedge clk);
  u_phy.cca_external = 1;
  sent_before = u_phy.psdus_sent;
  progress("medium busy while SNs 1 and 2 wait for retry");
  repeat (400 * CYC_PER_US) @(posedge clk);
  if (u_phy.psdus_sent != sent_before) fail("PSDU sent while the medium was busy");
  crypto_key_write(slot, CRYPTO_CCMP, 48'd700, 1'b1, entry);
  write_info($sformatf("phase 1 first_psdu %0d rekey %0d", first_psdu, cycle));
  repeat (20 * CYC_PER_US) @(posedge clk);
  u_phy.cca_external = 0;
  progress("medium idle after the key write");
  crypto_wait_tx_msdus(KEY_LATE_MSDUS, 3000000, 1500000);

  // Clear the slot and queue eight long MSDUs, the buffers from SN 6 on late
  crypto_key_write(slot, CRYPTO_CCMP, 48'd0, 1'b0, entry);
  crypto_queue_msdus(4, KEY_LATE_MSDUS, KEY_AIR_MSDUS, KEY_AIR_LEN, KEY_AIR_LEN, 1'b0, 4'd0);
  u_mem.slow_lo = key_retry_buffer(KEY_LATE_MSDUS + 2);
  u_mem.slow_hi = key_retry_buffer(KEY_LATE_MSDUS + 4) - 1;
  u_mem.slow_latency = KEY_AIR_LATE_CYC;
  first_psdu = u_phy.psdus_sent;
  progress("slot cleared, SNs 4 to 11 of 1,500 octets, the buffers from SN 6 on late");
  reg_write(ring_host_reg(4), 32'(KEY_LATE_MSDUS + KEY_AIR_MSDUS));

  // Make the slot valid while the A-MPDU planned plain is on air and its late buffers are
  // still being read, so the builder meets them only after the write
  start = cycle;
  while (!(u_phy.psdus_sent == first_psdu && u_phy.tx_active &&
           u_phy.tx_beats_taken * 8 >= KEY_AIR_REKEY_OCTET)) begin
    @(posedge clk);
    if (cycle - start > 1000000) begin
      fail("the A-MPDU of SNs 4 to 11 never reached its second MPDU");
      finish_test();
    end
  end
  octet_before = u_phy.tx_beats_taken * 8;
  crypto_key_write(slot, CRYPTO_CCMP, 48'd2000, 1'b1, entry);
  write_info($sformatf(
             "phase 2 first_psdu %0d rekey %0d octet_before %0d octet_after %0d",
             first_psdu,
             cycle,
             octet_before,
             u_phy.tx_beats_taken * 8
             ));
  if (u_phy.psdus_sent != first_psdu) fail("the A-MPDU left the air during the key write");
  u_mem.slow_lo = '1;
  u_mem.slow_hi = '0;
  crypto_wait_tx_msdus(KEY_LATE_MSDUS + KEY_AIR_MSDUS, 3000000, 1500000);
  progress($sformatf(
           "%0d PSDUs sent, %0d MPDUs good at the peer", u_phy.psdus_sent, u_phy.peer_mpdus_good));
endtask
