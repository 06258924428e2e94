// Transmit buffers followed by nonzero host octets

localparam int unsigned TAIL_FILL_OCTETS = 'h6000;
localparam int unsigned TAIL_GAP_MAX = 23;
localparam logic [47:0] TAIL_SA = 48'h5A_00_00_00_33_02;

// Fill the buffer area with nonzero octets, so every octet past a buffer end is nonzero
function automatic void tail_fill();
  for (int i = 0; i < TAIL_FILL_OCTETS; i++) begin
    u_mem.poke_byte(TX_BUF_BASE + AXI_ADDR_W'(i), 8'h80 | 8'(i * 37));
  end
endfunction

// Place one buffer of nonzero octets a few octets past the cursor
function automatic logic [AXI_ADDR_W-1:0] tail_buffer(input int unsigned len,
                                                      ref logic [AXI_ADDR_W-1:0] cursor,
                                                      ref octets_t body);
  logic [AXI_ADDR_W-1:0] addr;
  addr = cursor + AXI_ADDR_W'($urandom_range(TAIL_GAP_MAX, 0));
  for (int i = 0; i < len; i++) begin
    logic [7:0] value;
    value = 8'($urandom_range(255, 1));
    u_mem.poke_byte(addr + AXI_ADDR_W'(i), value);
    body.push_back(value);
  end
  cursor = addr + AXI_ADDR_W'(len);
  if (cursor - TX_BUF_BASE + TAIL_GAP_MAX >= TAIL_FILL_OCTETS) fail("buffers past the filled area");
  return addr;
endfunction

// Queue one MSDU in buffers of the lengths given and log it for the checker
function automatic void tail_msdu(input int unsigned ring, input logic [AXI_ADDR_W-1:0] ring_base,
                                  input int unsigned size_exp, ref int unsigned slot,
                                  input tx_desc_t head, input int unsigned lens[$],
                                  ref logic [AXI_ADDR_W-1:0] cursor);
  octets_t body;
  string text;
  int fd;
  foreach (lens[k]) begin
    tx_desc_t desc;
    desc = head;
    desc.first = (k == 0);
    desc.last = (k == lens.size() - 1);
    desc.buf_addr = tail_buffer(lens[k], cursor, body);
    desc.buf_len = 16'(lens[k]);
    if (k != 0) desc.cookie = 32'hFFFF_0000 + 32'(slot);
    write_desc(ring_base, size_exp, slot, desc);
    slot++;
  end
  text = "";
  foreach (body[i]) text = {text, $sformatf("%02h", body[i])};
  fd = $fopen({out_dir, "/tail_msdus.txt"}, "a");
  $fwrite(fd, "MSDU %0d %h %h %h %0d %0d %s\n", ring, head.cookie, head.da, head.sa, lens.size(),
          head.ht_control, text);
  $fclose(fd);
endfunction

// First descriptor of an MSDU to the peer
function automatic tx_desc_t tail_head(input int unsigned station, input logic [3:0] tid,
                                       input logic [31:0] cookie, input bit ht_control);
  tx_desc_t desc;
  desc = '0;
  desc.kind = KIND_QOS_DATA;
  desc.ht_control = ht_control;
  desc.station = STA_W'(station);
  desc.tid = tid;
  desc.da = u_phy.peer_addr;
  desc.sa = TAIL_SA;
  desc.cookie = cookie;
  return desc;
endfunction

// Three frames of 200 octets in two buffers each on the AC_VO ring, non-HT 54 Mb/s
task automatic test_tx_buf_tail_ring();
  localparam int unsigned FRAMES = 3;
  logic [AXI_ADDR_W-1:0] cursor;
  int unsigned slot;
  watchdog_cycles = 1500000;
  apply_reset($urandom_range(40, 8));
  clear_file("tail_msdus.txt");
  clear_file("crypto_keys.txt");
  basic_setup(CTRL_RX_ENABLE | CTRL_TX_ENABLE);
  station_setup(1, u_phy.peer_addr, nonht_rate(4'd7), MAX_MPDU_3895, 1'b0);
  ring_setup(AC_VO, TX_RING_BASE, 4);
  ring_setup(TABLE_RING_TX_CPL, TX_CPL_BASE, 4);
  write_info($sformatf("tail mac %h bssid %h peer %h ring %0d tid 6 basic_rates %0d",
                       u_phy.mac_addr, u_phy.mac_addr, u_phy.peer_addr, AC_VO, 8'h15));
  tail_fill();
  cursor = TX_BUF_BASE + AXI_ADDR_W'($urandom_range(15, 1));
  slot = 0;
  for (int i = 0; i < FRAMES; i++) begin
    int unsigned lens[$];
    int unsigned first_len;
    first_len = (i == 0) ? 75 : $urandom_range(180, 20);
    lens = '{first_len, 200 - first_len};
    tail_msdu(AC_VO, TX_RING_BASE, 4, slot, tail_head(1, 4'd6, 32'hA700_0000 + 32'(i), 1'b0), lens,
              cursor);
  end
  progress("three frames of 200 octets in two buffers each on AC_VO, nonzero octets past every buffer");
  reg_write(ring_host_reg(AC_VO), 32'(slot));
  wait_completions(TX_CPL_BASE, FRAMES, 1000000, "AC_VO completions", 400000);
  repeat (2000) @(posedge clk);
  dump_region("tx_cpl.txt", TX_CPL_BASE, 16 * 16);
  progress($sformatf("%0d PSDUs sent", u_phy.psdus_sent));
endtask

// Session MSDUs of one buffer each at arbitrary addresses, under a key
task automatic tail_session(input string name, input bit amsdu_ok, input logic cipher,
                            input int unsigned count, input int unsigned min_len,
                            input int unsigned max_len);
  localparam logic [11:0] SSN = 12'd4080;
  phy_rate_t rate;
  keys_slot_t entry;
  logic [AXI_ADDR_W-1:0] cursor;
  int unsigned slot;
  rate = vht_rate(7, 2, BW_80, 1'b1, 1'b1);
  watchdog_cycles = 3000000;
  crypto_tx_setup(rate, amsdu_ok ? MAX_MPDU_3895 : MAX_MPDU_11454, amsdu_ok, 64, SSN, TX_TID);
  clear_file("tail_msdus.txt");
  write_info($sformatf("tail mac %h bssid %h peer %h ring 4 tid %0d ssn %0d basic_rates %0d",
                       u_phy.mac_addr, u_phy.mac_addr, u_phy.peer_addr, TX_TID, SSN, 8'h15));
  crypto_key_write(crypto_pairwise_slot(CRYPTO_STATION, 2'd0), cipher, 48'h0000_0001_FFF0, 1'b1,
                   entry);
  tail_fill();
  cursor = TX_BUF_BASE + AXI_ADDR_W'($urandom_range(15, 1));
  slot = 0;
  for (int i = 0; i < count; i++) begin
    tx_desc_t head;
    int unsigned lens[$];
    head = tail_head(CRYPTO_STATION, TX_TID, 32'hC700_0000 + 32'(i), amsdu_ok ? 1'b0 : 1'($urandom
                     ));
    if (amsdu_ok) begin
      head.da = 48'h00_00_00_01_DA_06 + 48'(2 * i);
      head.sa = TAIL_SA + 48'(2 * i);
    end
    lens = '{$urandom_range(max_len, min_len)};
    tail_msdu(4, crypto_ring_base(4), CRYPTO_RING_SIZE_EXP, slot, head, lens, cursor);
  end
  progress($sformatf("%s: %0d MSDUs of %0d to %0d octets, nonzero octets past every buffer", name,
                     count, min_len, max_len));
  reg_write(ring_host_reg(4), 32'(slot));
  crypto_wait_tx_msdus(count, 2500000, 800000);
  progress($sformatf("%0d PSDUs sent", u_phy.psdus_sent));
endtask

task automatic test_tx_buf_tail_session();
  tail_session("tx_buf_tail_session", 1'b0, CRYPTO_CCMP, 30, 40, 301);
endtask

task automatic test_tx_buf_tail_amsdu();
  tail_session("tx_buf_tail_amsdu", 1'b1, CRYPTO_GCMP, 12, 37, 257);
endtask
