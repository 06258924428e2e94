// Loopback host: registers, rings, traffic and its record

module tb_loop_host
  import clm_pkg::*;
#(
    parameter int unsigned HOST_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input  logic    mac_mem_aw_valid,
    input  axi_ax_t mac_mem_aw,
    output logic    mem_mac_aw_ready,
    input  logic    mac_mem_w_valid,
    input  axi_w_t  mac_mem_w,
    output logic    mem_mac_w_ready,
    output logic    mem_mac_b_valid,
    output axi_b_t  mem_mac_b,
    input  logic    mac_mem_b_ready,
    input  logic    mac_mem_ar_valid,
    input  axi_ax_t mac_mem_ar,
    output logic    mem_mac_ar_ready,
    output logic    mem_mac_r_valid,
    output axi_r_t  mem_mac_r,
    input  logic    mac_mem_r_ready,

    output logic      host_reg_aw_valid,
    output axil_ax_t  host_reg_aw,
    input  logic      reg_host_aw_ready,
    output logic      host_reg_w_valid,
    output axil_w_t   host_reg_w,
    input  logic      reg_host_w_ready,
    input  logic      reg_host_b_valid,
    input  axi_resp_e reg_host_b_resp,
    output logic      host_reg_b_ready,
    output logic      host_reg_ar_valid,
    output axil_ax_t  host_reg_ar,
    input  logic      reg_host_ar_ready,
    input  logic      reg_host_r_valid,
    input  axil_r_t   reg_host_r,
    output logic      host_reg_r_ready
);

  localparam int unsigned SESSIONS = 16;
  localparam int unsigned TX_RING_EXP = 7;
  localparam int unsigned TX_CPL_EXP = 9;
  localparam int unsigned RX_BUF_EXP = 10;
  localparam int unsigned RX_CPL_EXP = 9;
  localparam int unsigned RX_BUFFERS = 1000;
  localparam int unsigned RX_BUF_BYTES = 'h800;
  localparam int unsigned MSDU_STRIDE = 'h200;
  localparam int unsigned REG_TIMEOUT_CYC = 25000;
  localparam longint TABLE_SETTLE_CYC = 20000 + (AC_NUM + build_sessions(1'b0)) * WIN_SIZE;

  localparam logic [AXI_ADDR_W-1:0] TX_RING_BASE = 40'h00_0030_0000;
  localparam logic [AXI_ADDR_W-1:0] TX_CPL_BASE = 40'h00_0040_0000;
  localparam logic [AXI_ADDR_W-1:0] RX_BUF_RING_BASE = 40'h00_0010_0000;
  localparam logic [AXI_ADDR_W-1:0] RX_CPL_BASE = 40'h00_0020_0000;
  localparam logic [AXI_ADDR_W-1:0] RX_BUF_BASE = 40'h00_0100_0000;
  localparam logic [AXI_ADDR_W-1:0] TX_BUF_BASE = 40'h00_0200_0000;

  localparam logic [15:0] REG_OWN_ADDR_LO = 16'h0100;
  localparam logic [15:0] REG_OWN_ADDR_HI = 16'h0104;
  localparam logic [15:0] REG_BSSID_LO = 16'h0108;
  localparam logic [15:0] REG_BSSID_HI = 16'h010C;
  localparam logic [15:0] REG_CTRL = 16'h0110;
  localparam logic [15:0] REG_RX_BUF_SIZE = 16'h0134;
  localparam logic [15:0] REG_TBL_TABLE = 16'h0300;
  localparam logic [15:0] REG_TBL_INDEX = 16'h0304;
  localparam logic [15:0] REG_TBL_CMD = 16'h0308;
  localparam logic [15:0] REG_TBL_STATUS = 16'h030C;
  localparam logic [15:0] REG_TBL_DATA0 = 16'h0310;
  localparam logic [15:0] REG_CNT_BASE = 16'h0500;
  localparam int unsigned KEY_HALF = 512;

  // Identity and traffic, set by the testbench before start
  string name = "host";
  logic [47:0] own_addr;
  logic [47:0] peer_addr;
  logic [47:0] bssid;
  int unsigned peer_station = 0;
  phy_rate_t peer_rate;
  int unsigned msdus_per_session[SESSIONS];
  logic [11:0] tx_ssn[SESSIONS];
  logic [11:0] rx_ssn[SESSIONS];
  int unsigned len_min = 64;
  int unsigned len_max = 400;
  logic [15:0] hole_timeout_us = 16'd3000;
  int log_fd = 0;

  // Pairwise keys of the peer station, by key ID, and the key ID this host sends with
  bit keys_on = 1'b0;
  logic tx_key_id = 1'b0;
  logic key_cipher[2];
  logic [255:0] key_value[2];

  // Host record
  int unsigned errors = 0;
  int unsigned queued = 0;
  int unsigned queued_total = 0;
  int unsigned tx_cpls = 0;
  int unsigned tx_cpls_ok = 0;
  int unsigned tx_cpls_dropped = 0;
  int unsigned rx_delivered = 0;
  longint last_rx_cycle = 0;
  longint last_tx_cpl_cycle = 0;
  int unsigned posted[SESSIONS];
  int unsigned freed[SESSIONS];
  bit completed[SESSIONS][int unsigned];
  int unsigned tx_cpl_head = 0;
  int unsigned rx_cpl_head = 0;
  int unsigned rx_buf_producer = 0;
  bit buffer_held[RX_BUFFERS];
  int unsigned buffers_free[$];
  longint cycle = 0;

  semaphore port_lock = new(1);

  tb_loop_mem u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .mac_mem_aw_valid(mac_mem_aw_valid),
      .mac_mem_aw      (mac_mem_aw),
      .mem_mac_aw_ready(mem_mac_aw_ready),
      .mac_mem_w_valid (mac_mem_w_valid),
      .mac_mem_w       (mac_mem_w),
      .mem_mac_w_ready (mem_mac_w_ready),
      .mem_mac_b_valid (mem_mac_b_valid),
      .mem_mac_b       (mem_mac_b),
      .mac_mem_b_ready (mac_mem_b_ready),
      .mac_mem_ar_valid(mac_mem_ar_valid),
      .mac_mem_ar      (mac_mem_ar),
      .mem_mac_ar_ready(mem_mac_ar_ready),
      .mem_mac_r_valid (mem_mac_r_valid),
      .mem_mac_r       (mem_mac_r),
      .mac_mem_r_ready (mac_mem_r_ready)
  );

  always_ff @(posedge clk) cycle <= cycle + 1;

  initial begin
    host_reg_aw_valid = 1'b0;
    host_reg_aw = '0;
    host_reg_w_valid = 1'b0;
    host_reg_w = '0;
    host_reg_b_ready = 1'b0;
    host_reg_ar_valid = 1'b0;
    host_reg_ar = '0;
    host_reg_r_ready = 1'b0;
    for (int s = 0; s < SESSIONS; s++) begin
      posted[s] = 0;
      freed[s] = 0;
      msdus_per_session[s] = 0;
    end
  end

  function automatic void fail(input string what);
    errors++;
    $display("[%0d] %s: ERROR %s", cycle, name, what);
    if (log_fd != 0) $fwrite(log_fd, "ERROR %s %0d %s\n", name, cycle, what);
  endfunction

  // Register port, one access at a time
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    int unsigned waited;
    port_lock.get(1);
    host_reg_aw_valid <= 1'b1;
    host_reg_aw <= '{addr: addr, prot: 3'b000};
    host_reg_w_valid <= 1'b1;
    host_reg_w <= '{data: data, strb: 4'hF};
    host_reg_b_ready <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (reg_host_aw_ready) host_reg_aw_valid <= 1'b0;
      if (reg_host_w_ready) host_reg_w_valid <= 1'b0;
      if (++waited > REG_TIMEOUT_CYC) begin
        fail($sformatf("register write to %h not answered", addr));
        break;
      end
    end while (!(reg_host_b_valid && host_reg_b_ready));
    if (reg_host_b_resp != AXI_RESP_OKAY) fail($sformatf("write to %h answered %0d", addr, reg_host_b_resp));
    host_reg_aw_valid <= 1'b0;
    host_reg_w_valid <= 1'b0;
    host_reg_b_ready <= 1'b0;
    @(posedge clk);
    port_lock.put(1);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    int unsigned waited;
    port_lock.get(1);
    host_reg_ar_valid <= 1'b1;
    host_reg_ar <= '{addr: addr, prot: 3'b000};
    host_reg_r_ready <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (reg_host_ar_ready) host_reg_ar_valid <= 1'b0;
      if (++waited > REG_TIMEOUT_CYC) begin
        fail($sformatf("register read of %h not answered", addr));
        break;
      end
    end while (!(reg_host_r_valid && host_reg_r_ready));
    data = reg_host_r.data;
    host_reg_ar_valid <= 1'b0;
    host_reg_r_ready <= 1'b0;
    @(posedge clk);
    port_lock.put(1);
  endtask

  function automatic logic [15:0] ring_host_reg(input int unsigned ring);
    return 16'(16'h1000 + 8 * ring);
  endfunction

  // Write one table entry and wait for DONE
  task automatic table_write(input table_e table_id, input int unsigned index,
                             input logic [127:0] data);
    logic [31:0] status;
    reg_write(REG_TBL_TABLE, 32'(table_id));
    reg_write(REG_TBL_INDEX, 32'(index));
    for (int i = 0; i < 4; i++) reg_write(16'(REG_TBL_DATA0 + 4 * i), data[32*i+:32]);
    reg_write(REG_TBL_CMD, 32'h1);

    // Count polls only once the staging sweep and the scoreboard's record clear may have ended
    for (int polls = 0; polls < 1000 || cycle < TABLE_SETTLE_CYC; polls++) begin
      reg_read(REG_TBL_STATUS, status);
      if (!status[0] && status[1]) break;
    end
    if (status[0] || !status[1] || status[2])
      fail($sformatf("table %0d entry %0d write ended with status %h", table_id, index, status));
  endtask

  // Write the pairwise slot of one key ID whole: two key halves, then the control word
  task automatic key_install(input int unsigned key_id);
    int unsigned slot;
    slot = 2 * peer_station + key_id;
    table_write(TBL_KEY, slot, key_value[key_id][127:0]);
    table_write(TBL_KEY, KEY_HALF + slot, key_value[key_id][255:128]);
    table_write(TBL_KEY_CTRL, slot, 128'({1'b1, 1'b0, key_cipher[key_id], 48'd1}));
    if (log_fd != 0)
      $fwrite(log_fd, "KEY %s %0d %0d %0d %h\n", name, slot, key_id, key_cipher[key_id],
              key_value[key_id]);
    $display("[%0d] %s: key ID %0d in slot %0d, %s%s", cycle, name, key_id, slot,
             key_cipher[key_id] ? "GCMP-256" : "CCMP-128", key_id == tx_key_id ? ", sent with" : "");
  endtask

  task automatic ring_setup(input int unsigned ring, input logic [AXI_ADDR_W-1:0] base,
                            input int unsigned size_exp);
    ring_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.base = base;
    entry.size_exp = 4'(size_exp);
    table_write(TBL_RING, ring, 128'(entry));
  endtask

  // Station, sessions and rings
  task automatic setup_tables();
    sta_entry_t station;
    station = '0;
    station.valid = 1'b1;
    station.addr = peer_addr;
    station.aid = 12'(peer_station + 1);
    station.max_mpdu = MAX_MPDU_3895;
    station.max_ampdu_exp = 3'd7;
    station.amsdu_ok = 1'b0;
    station.rate = peer_rate;
    station.qos = 1'b1;
    station.tx_key_id = tx_key_id;
    table_write(TBL_STATION, peer_station, 128'(station));
    if (keys_on) for (int id = 0; id < 2; id++) key_install(id);
    for (int s = 0; s < SESSIONS; s++) begin
      tx_sess_entry_t tx_entry;
      rx_sess_entry_t rx_entry;
      tx_entry = '{valid: 1'b1, station: STA_W'(peer_station), tid: 4'(s), win_size: 7'd64,
                   ssn: tx_ssn[s], lifetime_us: 16'd0};
      rx_entry = '{valid: 1'b1, station: STA_W'(peer_station), tid: 4'(s), win_size: 7'd64,
                   ssn: rx_ssn[s], hole_timeout_us: hole_timeout_us};
      table_write(TBL_TX_SESS, s, 128'(tx_entry));
      table_write(TBL_RX_SESS, s, 128'(rx_entry));
      ring_setup(4 + s, TX_RING_BASE + AXI_ADDR_W'(s) * 'h1000, TX_RING_EXP);
    end
    ring_setup(260, TX_CPL_BASE, TX_CPL_EXP);
    ring_setup(262, RX_CPL_BASE, RX_CPL_EXP);
    ring_setup(261, RX_BUF_RING_BASE, RX_BUF_EXP);
  endtask

  // Hand one receive buffer to the block
  function automatic void give_buffer(input int unsigned index);
    logic [AXI_ADDR_W-1:0] addr;
    logic [127:0] entry;
    addr = RX_BUF_BASE + AXI_ADDR_W'(index) * RX_BUF_BYTES;
    entry = '0;
    entry[31:0] = addr[31:0];
    entry[39:32] = addr[39:32];
    entry[79:64] = 16'(index);
    u_mem.poke128(RX_BUF_RING_BASE + 16 * (rx_buf_producer % (1 << RX_BUF_EXP)), entry);
    rx_buf_producer++;
    buffer_held[index] = 1'b1;
  endfunction

  task automatic setup();
    reg_write(REG_OWN_ADDR_LO, own_addr[31:0]);
    reg_write(REG_OWN_ADDR_HI, {16'd0, own_addr[47:32]});
    reg_write(REG_BSSID_LO, bssid[31:0]);
    reg_write(REG_BSSID_HI, {16'd0, bssid[47:32]});
    reg_write(REG_RX_BUF_SIZE, RX_BUF_BYTES);
    setup_tables();
    for (int b = 0; b < RX_BUFFERS; b++) give_buffer(b);
    reg_write(ring_host_reg(261), 32'(rx_buf_producer % 65536));
    reg_write(REG_CTRL, 32'h3);
    for (int s = 0; s < SESSIONS; s++) queued_total += msdus_per_session[s];
    $display("[%0d] %s: set up, %0d MSDUs to send", cycle, name, queued_total);
  endtask

  // MSDU body: an identifying head and a counting tail
  function automatic logic [7:0] body_octet(input int unsigned session, input int unsigned index,
                                            input int unsigned k);
    case (k)
      0: return 8'(HOST_ID);
      1: return 8'(session);
      2: return 8'(index >> 8);
      3: return 8'(index);
      default: return 8'(index * 29 + session * 71 + HOST_ID * 113 + k * 11 + ((k * k) >> 5));
    endcase
  endfunction

  // Queue one MSDU on a session ring
  function automatic void queue_msdu(input int unsigned session);
    tx_desc_t desc;
    logic [255:0] bits;
    logic [AXI_ADDR_W-1:0] ring_slot;
    int unsigned index;
    int unsigned length;
    index = posted[session];
    length = $urandom_range(len_max, len_min);
    desc = '0;
    desc.first = 1'b1;
    desc.last = 1'b1;
    desc.kind = KIND_QOS_DATA;
    desc.buf_addr = TX_BUF_BASE + AXI_ADDR_W'(session * 512 + index) * MSDU_STRIDE;
    desc.buf_len = 16'(length);
    desc.station = STA_W'(peer_station);
    desc.tid = 4'(session);
    desc.da = peer_addr;
    desc.sa = own_addr;
    desc.cookie = 32'(HOST_ID << 28 | session << 16 | index);
    for (int k = 0; k < length; k++) u_mem.poke_byte(desc.buf_addr + k, body_octet(session, index, k));
    bits = desc;
    ring_slot = TX_RING_BASE + AXI_ADDR_W'(session) * 'h1000 + 32 * (index % (1 << TX_RING_EXP));
    for (int i = 0; i < 32; i++) u_mem.poke_byte(ring_slot + i, bits[8*i+:8]);
    if (log_fd != 0)
      $fwrite(log_fd, "MSDU %s %0d %0d %0d %h %0d\n", name, session, index, length, desc.cookie, cycle);
    posted[session]++;
    queued++;
  endfunction

  // Fill every session ring that has room
  task automatic post_descriptors();
    for (int s = 0; s < SESSIONS; s++) begin
      int unsigned first_new;
      first_new = posted[s];
      while (posted[s] < msdus_per_session[s] && posted[s] - freed[s] < (1 << TX_RING_EXP))
        queue_msdu(s);
      if (posted[s] != first_new) reg_write(ring_host_reg(4 + s), 32'(posted[s] % 65536));
    end
  endtask

  // Take one transmit completion
  function automatic void take_tx_cpl(input tx_cpl_t cpl);
    int unsigned session;
    int unsigned index;
    session = cpl.cookie[19:16];
    index = cpl.cookie[15:0];
    tx_cpls++;
    last_tx_cpl_cycle = cycle;
    if (log_fd != 0)
      $fwrite(log_fd, "TXCPL %s %0d %h %0d %0d %0d %0d %0d\n", name, cycle, cpl.cookie, cpl.sn,
              cpl.status, cpl.retries, cpl.ring, cpl.msdus);
    if (cpl.cookie[31:28] != 4'(HOST_ID) || session >= SESSIONS || index >= posted[session]) begin
      fail($sformatf("completion with unknown cookie %h", cpl.cookie));
      return;
    end
    if (completed[session].exists(index)) begin
      fail($sformatf("second completion for cookie %h", cpl.cookie));
      return;
    end
    if (cpl.ring != 9'(4 + session)) fail($sformatf("cookie %h completed on ring %0d", cpl.cookie, cpl.ring));
    completed[session][index] = 1'b1;
    if (cpl.status == TXS_OK) tx_cpls_ok++;
    else tx_cpls_dropped++;
    while (completed[session].exists(freed[session])) freed[session]++;
  endfunction

  task automatic poll_tx_cpls();
    int unsigned taken;
    taken = 0;
    forever begin
      tx_cpl_t cpl;
      logic expected_phase;
      expected_phase = ((tx_cpl_head >> TX_CPL_EXP) % 2) == 0;
      cpl = u_mem.peek128(TX_CPL_BASE + 16 * (tx_cpl_head % (1 << TX_CPL_EXP)));
      if (cpl.phase != expected_phase) break;
      take_tx_cpl(cpl);
      tx_cpl_head++;
      taken++;
    end
    if (taken != 0) reg_write(ring_host_reg(260), 32'(tx_cpl_head % 65536));
  endtask

  // Take one receive completion and log the delivered MPDU
  function automatic void take_rx_cpl(input rx_cpl_t cpl);
    logic [AXI_ADDR_W-1:0] addr;
    last_rx_cycle = cycle;
    if (log_fd != 0)
      $fwrite(log_fd, "RXCPL %s %0d %0d %0d %0d %0d %0d %0d ", name, cycle, cpl.status,
              cpl.in_session, cpl.tid, cpl.sn, cpl.length, cpl.buf_index);
    if (cpl.status == RXS_FLUSHED || cpl.status == RXS_REPLAY) begin
      if (log_fd != 0) $fwrite(log_fd, "-\n");
      return;
    end
    if (cpl.buf_index >= RX_BUFFERS || !buffer_held[cpl.buf_index]) begin
      fail($sformatf("completion names buffer %0d, which the block does not hold", cpl.buf_index));
      if (log_fd != 0) $fwrite(log_fd, "-\n");
      return;
    end
    addr = RX_BUF_BASE + AXI_ADDR_W'(cpl.buf_index) * RX_BUF_BYTES;
    if (log_fd != 0) begin
      if (cpl.status == RXS_OK && cpl.length + 4 <= RX_BUF_BYTES) begin
        for (int k = 0; k < int'(cpl.length) + 4; k++) $fwrite(log_fd, "%02h", u_mem.peek_byte(addr + k));
        $fwrite(log_fd, "\n");
      end else begin
        $fwrite(log_fd, "-\n");
      end
    end
    if (cpl.status == RXS_OK) rx_delivered++;
    buffer_held[cpl.buf_index] = 1'b0;
    buffers_free.push_back(cpl.buf_index);
  endfunction

  task automatic poll_rx_cpls();
    int unsigned taken;
    taken = 0;
    forever begin
      rx_cpl_t cpl;
      logic expected_phase;
      expected_phase = ((rx_cpl_head >> RX_CPL_EXP) % 2) == 0;
      cpl = u_mem.peek128(RX_CPL_BASE + 16 * (rx_cpl_head % (1 << RX_CPL_EXP)));
      if (cpl.phase != expected_phase) break;
      take_rx_cpl(cpl);
      rx_cpl_head++;
      taken++;
    end
    if (taken == 0) return;
    reg_write(ring_host_reg(262), 32'(rx_cpl_head % 65536));
    while (buffers_free.size() != 0) give_buffer(buffers_free.pop_front());
    reg_write(ring_host_reg(261), 32'(rx_buf_producer % 65536));
  endtask

  // Host activity until stopped
  bit running = 1'b0;

  task automatic run_traffic();
    running = 1'b1;
    while (running) begin
      post_descriptors();
      poll_tx_cpls();
      poll_rx_cpls();
      repeat (500) @(posedge clk);
    end
  endtask

  // Read the error counters into the log
  task automatic log_counters();
    logic [31:0] value;
    string line;
    line = "";
    for (int i = 0; i < 11; i++) begin
      reg_read(16'(REG_CNT_BASE + 4 * i), value);
      line = {line, $sformatf(" %0d", value)};
    end
    $display("[%0d] %s: counters bad_fcs bad_delim phy_err no_buffer duplicate retry drop ack cts ba cts_nav:%s",
             cycle, name, line);
    if (log_fd != 0) $fwrite(log_fd, "COUNTERS %s%s\n", name, line);
  endtask

endmodule
