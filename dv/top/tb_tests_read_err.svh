// Transmit read error tests

localparam int unsigned READ_ERR_RING_EXP = 5;
localparam logic [AXI_ADDR_W-1:0] READ_ERR_SESSION_BASE = TX_RING_BASE + 'hA000;
localparam logic [AXI_ADDR_W-1:0] READ_ERR_BE_BASE = TX_RING_BASE + 'hB000;
localparam logic [AXI_ADDR_W-1:0] READ_ERR_BUF_BASE = TX_BUF_BASE + 'h40_0000;

typedef struct {
  bit          first;
  bit          last;
  int unsigned len;
} read_err_slot_t;

typedef struct {
  int unsigned slot;
  logic [31:0] cookie;
  tx_status_e  status;
  int unsigned msdus;
  bit          retried;
} read_err_want_t;

function automatic logic [AXI_ADDR_W-1:0] read_err_buffer(input int unsigned ring,
                                                         input int unsigned slot);
  return READ_ERR_BUF_BASE + AXI_ADDR_W'(ring * 32 + slot) * 'h800;
endfunction

function automatic logic [31:0] read_err_cookie(input int unsigned ring, input int unsigned slot);
  return 32'hF000_0000 + (32'(ring) << 8) + 32'(slot);
endfunction

// Write one ring of chained descriptors
task automatic read_err_fill(input int unsigned ring, input logic [AXI_ADDR_W-1:0] base,
                            input logic [3:0] tid, input read_err_slot_t slots[]);
  foreach (slots[i]) begin
    tx_desc_t desc;
    desc = make_desc(1, tid, read_err_buffer(ring, i), slots[i].len, read_err_cookie(ring, i), 1'b0);
    desc.first = slots[i].first;
    desc.last  = slots[i].last;
    write_desc(base, READ_ERR_RING_EXP, i, desc);
  end
endtask

// Compare the completions of one ring. Completions come in the order MPDUs resolve, so a
// session's are taken in SN order, which is ring order, and a category ring's as written.
task automatic read_err_check(input int unsigned ring, input int unsigned done,
                             input read_err_want_t want[], input bit session);
  int unsigned n;
  int unsigned next_sn;
  tx_cpl_t got[$];
  tx_cpl_t by_sn[int unsigned];
  for (int i = 0; i < done; i++) begin
    tx_cpl_t cpl;
    cpl = peek128(TX_CPL_BASE + 16 * i);
    if (int'(cpl.ring) != ring) continue;
    if (session) by_sn[int'(cpl.sn)] = cpl;
    got.push_back(cpl);
  end
  if (session) begin
    if (by_sn.size() != got.size()) fail($sformatf("ring %0d: two completions share an SN", ring));
    got.delete();
    for (int unsigned k = 0; k < want.size(); k++) begin
      if (by_sn.exists(k)) got.push_back(by_sn[k]);
    end
  end
  n = 0;
  next_sn = 0;
  foreach (got[i]) begin
    tx_cpl_t cpl;
    cpl = got[i];
    if (n >= want.size()) begin
      fail($sformatf("ring %0d: completion %0d is one too many (cookie %h)", ring, i, cpl.cookie));
      n++;
      continue;
    end
    progress($sformatf("ring %0d: slot %0d status %0d msdus %0d retries %0d sn %0d cookie %h",
                       ring, want[n].slot, cpl.status, cpl.msdus, cpl.retries, cpl.sn,
                       cpl.cookie));
    expect_equal($sformatf("ring %0d slot %0d status", ring, want[n].slot), cpl.status,
                 want[n].status);
    expect_equal($sformatf("ring %0d slot %0d cookie", ring, want[n].slot), cpl.cookie,
                 want[n].cookie);
    expect_equal($sformatf("ring %0d slot %0d msdus", ring, want[n].slot), cpl.msdus,
                 16'(want[n].msdus));
    // A frame whose buffer reads all fail never goes on air, so only its reads show the retries
    if (want[n].retried) begin
      expect_equal($sformatf("ring %0d slot %0d retries", ring, want[n].slot), cpl.retries, 4'd0);
      if (u_mem.error_bursts_at(read_err_buffer(ring, want[n].slot)) < 2) begin
        fail($sformatf("ring %0d slot %0d: failed read not retried", ring, want[n].slot));
      end
    end

    // Session completions take SNs in ring order, the failed slots included
    if (session) begin
      expect_equal($sformatf("ring %0d slot %0d SN", ring, want[n].slot), cpl.sn, 12'(next_sn));
      next_sn++;
    end else if (want[n].status == TXS_FETCH_ERROR && want[n].cookie == '0) begin
      expect_equal($sformatf("ring %0d slot %0d SN", ring, want[n].slot), cpl.sn, 12'd0);
    end
    n++;
  end
  if (n < want.size()) fail($sformatf("ring %0d: %0d of %0d completions", ring, n, want.size()));
endtask

// An A-MSDU chain split by a descriptor error on a session ring, and descriptor and buffer
// read errors on a category ring
task automatic test_tx_read_err_chain();
  phy_rate_t rate;
  read_err_slot_t session_slots[];
  read_err_slot_t ring_slots[];
  read_err_want_t session_want[];
  read_err_want_t ring_want[];
  logic [31:0] hw_index;
  int unsigned total;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 4000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  reg_write(REG_RETRY_LIMIT, 32'h0000_0303);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b1);
  tx_session_setup(0, 1, 4'd0, 12'd0);
  ring_setup(4, READ_ERR_SESSION_BASE, READ_ERR_RING_EXP);
  ring_setup(AC_BE, READ_ERR_BE_BASE, READ_ERR_RING_EXP);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 6);
  u_phy.peer_answers = 1'b1;
  u_phy.peer_open_session(4'd0, 12'd0);

  // Session ring: MSDU A in slots 0 and 1, MSDU B in slots 2 to 4 whose slot 3 fails, so
  // slot 4 is left without its first descriptor, then C in slot 5 and D in slots 6 and 7. The
  // peer takes A-MSDUs, so C and D share one MPDU.
  session_slots = '{
      '{1'b1, 1'b0, 300},
      '{1'b0, 1'b1, 200},
      '{1'b1, 1'b0, 400},
      '{1'b0, 1'b0, 100},
      '{1'b0, 1'b1, 150},
      '{1'b1, 1'b1, 500},
      '{1'b1, 1'b0, 250},
      '{1'b0, 1'b1, 250}
  };
  session_want = '{
      '{0, read_err_cookie(4, 0), TXS_OK, 2, 1'b0},
      '{2, read_err_cookie(4, 2), TXS_FETCH_ERROR, 2, 1'b0},
      '{4, 32'd0, TXS_FETCH_ERROR, 1, 1'b0},
      '{5, read_err_cookie(4, 5), TXS_OK, 3, 1'b0}
  };

  // Category ring: a frame, a failed descriptor, a frame whose buffer fails, a frame
  ring_slots = '{'{1'b1, 1'b1, 120}, '{1'b1, 1'b1, 140}, '{1'b1, 1'b1, 160}, '{1'b1, 1'b1, 180}};
  ring_want = '{
      '{0, read_err_cookie(AC_BE, 0), TXS_OK, 1, 1'b0},
      '{1, 32'd0, TXS_FETCH_ERROR, 1, 1'b0},
      '{2, read_err_cookie(AC_BE, 2), TXS_FETCH_ERROR, 1, 1'b1},
      '{3, read_err_cookie(AC_BE, 3), TXS_OK, 1, 1'b0}
  };

  read_err_fill(4, READ_ERR_SESSION_BASE, 4'd0, session_slots);
  read_err_fill(AC_BE, READ_ERR_BE_BASE, 4'd0, ring_slots);
  u_mem.add_read_error(READ_ERR_SESSION_BASE + 32 * 3, READ_ERR_SESSION_BASE + 32 * 3 + 31,
                       AXI_RESP_SLVERR);
  u_mem.add_read_error(READ_ERR_BE_BASE + 32 * 1, READ_ERR_BE_BASE + 32 * 1 + 31,
                       AXI_RESP_DECERR);
  u_mem.add_read_error(read_err_buffer(AC_BE, 2), read_err_buffer(AC_BE, 2) + 'h7FF,
                       AXI_RESP_SLVERR);

  progress("session ring 4 with a split A-MSDU chain, AC_BE ring with two read errors");
  reg_write(ring_host_reg(4), 32'(session_slots.size()));
  reg_write(ring_host_reg(AC_BE), 32'(ring_slots.size()));
  total = session_want.size() + ring_want.size();
  wait_completions(TX_CPL_BASE, total, 3000000, "completions of both rings");
  repeat (2000) @(posedge clk);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 16 * (total + 1));
  begin
    tx_cpl_t extra;
    extra = peek128(TX_CPL_BASE + 16 * total);
    if (extra.phase) fail($sformatf("completion %0d beyond the %0d expected", total, total));
  end

  read_err_check(4, total, session_want, 1'b1);
  read_err_check(AC_BE, total, ring_want, 1'b0);
  reg_read(ring_host_reg(4) + 16'd4, hw_index);
  expect_equal("ring 4 consumer index", hw_index[15:0], 16'(session_slots.size()));
  reg_read(ring_host_reg(AC_BE) + 16'd4, hw_index);
  expect_equal("AC_BE consumer index", hw_index[15:0], 16'(ring_slots.size()));
  u_mem.clear_read_errors();
endtask

// Fill each buffer with a stride of its own, so no buffer's octets appear inside another's
function automatic logic [7:0] chain_long_octet(input int unsigned ring, input int unsigned slot,
                                                input int unsigned i);
  return 8'(ring * 53 + slot * 11 + i * (2 * slot + 1));
endfunction

// Write one ring of MSDUs of the given descriptor counts with known buffer octets, and log each
// descriptor for the checker
task automatic chain_long_fill(input int unsigned ring, input logic [AXI_ADDR_W-1:0] base,
                               input int unsigned counts[], input int unsigned lengths[]);
  int fd;
  int unsigned slot;
  fd = $fopen({out_dir, "/chain_descs.txt"}, "a");
  slot = 0;
  foreach (counts[m]) begin
    for (int unsigned k = 0; k < counts[m]; k++) begin
      tx_desc_t desc;
      logic [AXI_ADDR_W-1:0] buffer;
      buffer = read_err_buffer(ring, slot);
      desc = make_desc(1, 4'd0, buffer, lengths[m], read_err_cookie(ring, slot), 1'b0);
      desc.first = (k == 0);
      desc.last = (k == counts[m] - 1);
      write_desc(base, READ_ERR_RING_EXP, slot, desc);
      $fwrite(fd, "DESC %0d %0d %0d %0d %0d %h ", ring, slot, desc.first, desc.last, lengths[m],
              read_err_cookie(ring, slot));
      for (int unsigned i = 0; i < lengths[m]; i++) begin
        u_mem.poke_byte(buffer + AXI_ADDR_W'(i), chain_long_octet(ring, slot, i));
        $fwrite(fd, "%02h", chain_long_octet(ring, slot, i));
      end
      $fwrite(fd, "\n");
      slot++;
    end
  end
  $fclose(fd);
endtask

// Chains of 9 and 17 descriptors between single MSDUs on a session ring and on a category ring
task automatic test_tx_chain_long();
  phy_rate_t rate;
  int unsigned counts[];
  int unsigned session_lengths[];
  int unsigned ring_lengths[];
  int unsigned slots;
  logic [31:0] hw_index;
  rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
  watchdog_cycles = 4000000;
  apply_reset($urandom_range(40, 8));
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, rate, MAX_MPDU_11454, 1'b0);
  tx_session_setup(0, 1, 4'd0, 12'd0);
  ring_setup(4, READ_ERR_SESSION_BASE, READ_ERR_RING_EXP);
  ring_setup(AC_BE, READ_ERR_BE_BASE, READ_ERR_RING_EXP);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 6);
  u_phy.peer_answers = 1'b1;
  u_phy.peer_open_session(4'd0, 12'd0);

  // Lay both rings out alike, with shorter buffers in the longer chains
  counts = '{1, 1, 9, 1, 17, 1, 1};
  session_lengths = '{300, 200, 100, 400, 60, 500, 250};
  ring_lengths = '{320, 220, 90, 420, 50, 520, 270};
  slots = 0;
  foreach (counts[m]) slots += counts[m];
  chain_long_fill(4, READ_ERR_SESSION_BASE, counts, session_lengths);
  chain_long_fill(AC_BE, READ_ERR_BE_BASE, counts, ring_lengths);
  write_info($sformatf("slots %0d", slots));

  progress("session ring 4 and AC_BE ring, each with chains of 9 and 17 descriptors");
  reg_write(ring_host_reg(4), 32'(slots));
  reg_write(ring_host_reg(AC_BE), 32'(slots));
  wait_completions(TX_CPL_BASE, 20, 3000000, "completions of both rings");
  repeat (4000) @(posedge clk);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 16 * 64);

  // Read the consumer indices for the checker
  reg_read(ring_host_reg(4) + 16'd4, hw_index);
  write_info($sformatf("consumer 4 %0d", hw_index[15:0]));
  expect_equal("ring 4 consumer index", hw_index[15:0], 16'(slots));
  reg_read(ring_host_reg(AC_BE) + 16'd4, hw_index);
  write_info($sformatf("consumer %0d %0d", AC_BE, hw_index[15:0]));
  expect_equal("AC_BE consumer index", hw_index[15:0], 16'(slots));
endtask
