// Host driver tasks: registers, tables, rings and descriptors

// Register accesses queue here and one driver process serves them in order,
// so processes running at the same time never drive the bus together
typedef struct {
  bit          write;
  logic [15:0] addr;
  logic [31:0] data;
  logic [3:0]  strb;
} reg_request_t;

typedef struct {
  logic [31:0] data;
  axi_resp_e   resp;
} reg_result_t;

reg_request_t reg_request_q[$];
reg_result_t reg_results[int unsigned];
int unsigned reg_requests_posted = 0;
int unsigned reg_requests_taken = 0;
int unsigned reg_requests_done = 0;

// The helpers are static methods of a class, because a class method is
// compiled once and a module task is inlined at every call site.
class host_api;

  // Hold reset, then release it on a clock edge
  static task automatic apply_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    // Check from here on: before the first reset the state is random
    $asserton;
    rst_n <= 1'b1;
    reset_release_cycle = cycle + 1;
  endtask

  // Drive one AXI-Lite write
  static task automatic reg_bus_write(input reg_request_t request, output reg_result_t result);
    bit aw_done;
    bit w_done;
    int unsigned waited;
    host_reg_aw_valid <= 1'b1;
    host_reg_aw <= '{addr: request.addr, prot: 3'b000};
    host_reg_w_valid <= 1'b1;
    host_reg_w <= '{data: request.data, strb: request.strb};
    aw_done = 1'b0;
    w_done = 1'b0;
    waited = 0;
    result.data = '0;
    result.resp = AXI_RESP_DECERR;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (host_reg_aw_valid && reg_host_aw_ready) begin
        aw_done = 1'b1;
        host_reg_aw_valid <= 1'b0;
      end
      if (host_reg_w_valid && reg_host_w_ready) begin
        w_done = 1'b1;
        host_reg_w_valid <= 1'b0;
      end
      if (++waited > REG_TIMEOUT_CYC) begin
        fail($sformatf("register write to %h not taken in %0d cycles", request.addr, REG_TIMEOUT_CYC
             ));
        host_reg_aw_valid <= 1'b0;
        host_reg_w_valid  <= 1'b0;
        finish_test();
      end
    end
    host_reg_b_ready <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > REG_TIMEOUT_CYC) begin
        fail($sformatf("no write response from %h", request.addr));
        finish_test();
      end
    end while (!(reg_host_b_valid && host_reg_b_ready));
    result.resp = reg_host_b_resp;
    host_reg_b_ready <= 1'b0;
  endtask

  // Drive one AXI-Lite read
  static task automatic reg_bus_read(input reg_request_t request, output reg_result_t result);
    int unsigned waited;
    host_reg_ar_valid <= 1'b1;
    host_reg_ar <= '{addr: request.addr, prot: 3'b000};
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > REG_TIMEOUT_CYC) begin
        fail($sformatf("register read of %h not taken in %0d cycles", request.addr, REG_TIMEOUT_CYC
             ));
        host_reg_ar_valid <= 1'b0;
        finish_test();
      end
    end while (!(host_reg_ar_valid && reg_host_ar_ready));
    host_reg_ar_valid <= 1'b0;
    host_reg_r_ready  <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > REG_TIMEOUT_CYC) begin
        fail($sformatf("no read data from %h", request.addr));
        finish_test();
      end
    end while (!(reg_host_r_valid && host_reg_r_ready));
    result.data = reg_host_r.data;
    result.resp = reg_host_r.resp;
    host_reg_r_ready <= 1'b0;
  endtask

  // Pass the registers the PHY model checks against
  static function automatic void note_reg_write(input logic [15:0] addr, input logic [31:0] data,
                                                input logic [3:0] strb);
    if (strb == 4'hF) u_phy.note_register(addr, data);
  endfunction

  // Post one access and wait for its result
  static task automatic reg_access(input bit write, input logic [15:0] addr,
                                   input logic [31:0] data, input logic [3:0] strb,
                                   output reg_result_t result);
    int unsigned ticket;
    ticket = reg_requests_posted;
    reg_request_q.push_back('{write: write, addr: addr, data: data, strb: strb});
    reg_requests_posted++;
    wait (reg_requests_done > ticket);
    result = reg_results[ticket];
    reg_results.delete(ticket);
  endtask

  // Write one register, returning the response
  static task automatic reg_write_resp(input logic [15:0] addr, input logic [31:0] data,
                                       output axi_resp_e resp, input logic [3:0] strb = 4'hF);
    reg_result_t result;
    reg_access(1'b1, addr, data, strb, result);
    resp = result.resp;
    if (resp == AXI_RESP_OKAY) note_reg_write(addr, data, strb);
  endtask

  // Read one register, returning data and response
  static task automatic reg_read_resp(input logic [15:0] addr, output logic [31:0] data,
                                      output axi_resp_e resp);
    reg_result_t result;
    reg_access(1'b0, addr, '0, '0, result);
    data = result.data;
    resp = result.resp;
  endtask

  static task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    axi_resp_e resp;
    reg_write_resp(addr, data, resp);
    if (resp != AXI_RESP_OKAY) fail($sformatf("write to %h answered %s", addr, resp.name()));
  endtask

  static task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    axi_resp_e resp;
    reg_read_resp(addr, data, resp);
    if (resp != AXI_RESP_OKAY) fail($sformatf("read of %h answered %s", addr, resp.name()));
  endtask

  static function automatic logic [15:0] ring_host_reg(input int unsigned ring);
    return 16'(16'h1000 + 8 * ring);
  endfunction

  // Write a whole table entry through the window and wait for DONE
  static task automatic table_write(input table_e table_id, input int unsigned index,
                                    input logic [127:0] data);
    logic [31:0] status;
    int unsigned polls;
    reg_write(REG_TBL_TABLE, 32'(table_id));
    reg_write(REG_TBL_INDEX, 32'(index));
    for (int i = 0; i < 4; i++) reg_write(16'(REG_TBL_DATA0 + 4 * i), data[32*i+:32]);
    reg_write(REG_TBL_CMD, 32'h1);
    polls = 0;
    do begin
      reg_read(REG_TBL_STATUS, status);

      // Count polls only once the transmit scoreboard may have cleared its records after reset
      if (cycle - reset_release_cycle > SWEEP_MAX_CYC + RECORD_CLEAR_CYC) polls++;
      if (polls > 1000) begin
        fail($sformatf("table %s entry %0d write never completed", table_id.name(), index));
        finish_test();
      end
    end while (status[0] || !status[1]);
    if (status[2]) fail($sformatf("table %s entry %0d write refused", table_id.name(), index));
  endtask

  static task automatic table_read(input table_e table_id, input int unsigned index,
                                   output logic [127:0] data);
    logic [31:0] status;
    int unsigned polls;
    reg_write(REG_TBL_TABLE, 32'(table_id));
    reg_write(REG_TBL_INDEX, 32'(index));
    reg_write(REG_TBL_CMD, 32'h2);
    polls = 0;
    do begin
      reg_read(REG_TBL_STATUS, status);

      // Count polls only once the transmit scoreboard may have cleared its records after reset
      if (cycle - reset_release_cycle > SWEEP_MAX_CYC + RECORD_CLEAR_CYC) polls++;
      if (polls > 1000) begin
        fail($sformatf("table %s entry %0d read never completed", table_id.name(), index));
        finish_test();
      end
    end while (status[0] || !status[1]);
    for (int i = 0; i < 4; i++) reg_read(16'(REG_TBL_DATA0 + 4 * i), data[32*i+:32]);
  endtask

  static task automatic ring_setup(input int unsigned ring, input logic [AXI_ADDR_W-1:0] base,
                                   input int unsigned size_exp);
    ring_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.base = base;
    entry.size_exp = 4'(size_exp);
    table_write(TBL_RING, ring, 128'(entry));
  endtask

  static task automatic station_setup(input int unsigned index, input logic [47:0] addr,
                                      input phy_rate_t rate, input max_mpdu_e max_mpdu,
                                      input bit amsdu_ok);
    sta_entry_t entry;
    // Refuse a group address, because no station sends from one
    if (addr[0]) fail($sformatf("station %0d address %h has the group bit set", index, addr));
    entry = '0;
    entry.valid = 1'b1;
    entry.addr = addr;
    entry.aid = 12'(index + 1);
    entry.max_mpdu = max_mpdu;
    entry.max_ampdu_exp = 3'd7;
    entry.amsdu_ok = amsdu_ok;
    entry.rate = rate;
    entry.qos = 1'b1;
    table_write(TBL_STATION, index, 128'(entry));
  endtask

  static task automatic rx_session_setup(input int unsigned index, input int unsigned station,
                                         input logic [3:0] tid, input logic [11:0] ssn,
                                         input logic [15:0] hole_timeout_us);
    rx_sess_entry_t entry;
    entry.valid = 1'b1;
    entry.station = STA_W'(station);
    entry.tid = tid;
    entry.win_size = 7'd64;
    entry.ssn = ssn;
    entry.hole_timeout_us = hole_timeout_us;
    table_write(TBL_RX_SESS, index, 128'(entry));
  endtask

  static task automatic tx_session_setup(input int unsigned index, input int unsigned station,
                                         input logic [3:0] tid, input logic [11:0] ssn);
    tx_sess_entry_t entry;
    entry.valid = 1'b1;
    entry.station = STA_W'(station);
    entry.tid = tid;
    entry.win_size = 7'd64;
    entry.ssn = ssn;
    entry.lifetime_us = '0;
    table_write(TBL_TX_SESS, index, 128'(entry));
  endtask

  // Own address, BSSID and enables
  static task automatic basic_setup(input logic [31:0] ctrl);
    reg_write(REG_OWN_ADDR_LO, u_phy.mac_addr[31:0]);
    reg_write(REG_OWN_ADDR_HI, {16'd0, u_phy.mac_addr[47:32]});
    reg_write(REG_BSSID_LO, u_phy.mac_addr[31:0]);
    reg_write(REG_BSSID_HI, {16'd0, u_phy.mac_addr[47:32]});
    reg_write(REG_CTRL, ctrl);
  endtask

  // Receive buffer ring with count buffers, and the receive completion ring
  static task automatic rx_rings_setup(input int unsigned size_exp, input int unsigned count);
    for (int i = 0; i < (1 << size_exp); i++) begin
      logic [AXI_ADDR_W-1:0] addr;
      addr = RX_BUF_BASE + AXI_ADDR_W'(i) * RX_BUF_STRIDE;
      u_mem.poke_word32(RX_BUF_RING_BASE + 16 * i, addr[31:0]);
      u_mem.poke_word32(RX_BUF_RING_BASE + 16 * i + 4, 32'(addr[39:32]));
      u_mem.poke_word32(RX_BUF_RING_BASE + 16 * i + 8, 32'(i));
      u_mem.poke_word32(RX_BUF_RING_BASE + 16 * i + 12, 32'd0);
    end
    ring_setup(TABLE_RING_RX_BUF, RX_BUF_RING_BASE, size_exp);
    ring_setup(TABLE_RING_RX_CPL, RX_CPL_BASE, size_exp);
    reg_write(ring_host_reg(REG_RING_RX_BUF), 32'(count));
  endtask

  // Write one transmit descriptor into its ring slot
  static function automatic void write_desc(input logic [AXI_ADDR_W-1:0] base,
                                            input int unsigned size_exp, input int unsigned index,
                                            input tx_desc_t desc);
    logic [255:0] bits;
    logic [AXI_ADDR_W-1:0] addr;
    bits = desc;
    addr = base + 32 * (index % (1 << size_exp));
    for (int i = 0; i < 32; i++) u_mem.poke_byte(addr + i, bits[8*i+:8]);
  endfunction

  // One MSDU per descriptor with a counting body; returns the descriptor
  static function automatic tx_desc_t make_desc(
      input int unsigned station, input logic [3:0] tid, input logic [AXI_ADDR_W-1:0] buf_addr,
      input int unsigned len, input logic [31:0] cookie, input bit ht_control);
    tx_desc_t desc;
    desc = '0;
    desc.first = 1'b1;
    desc.last = 1'b1;
    desc.kind = KIND_QOS_DATA;
    desc.ht_control = ht_control;
    desc.buf_addr = buf_addr;
    desc.buf_len = 16'(len);
    desc.station = STA_W'(station);
    desc.tid = tid;
    desc.da = u_phy.peer_addr;
    desc.sa = u_phy.mac_addr;
    desc.cookie = cookie;
    for (int i = 0; i < len; i++) u_mem.poke_byte(buf_addr + i, 8'(cookie[7:0] * 7 + i));
    return desc;
  endfunction

  static function automatic logic [127:0] peek128(input logic [AXI_ADDR_W-1:0] addr);
    logic [127:0] value;
    for (int i = 0; i < 16; i++) value[8*i+:8] = u_mem.peek_byte(addr + i);
    return value;
  endfunction

  // Wait until count completions with phase 1 sit in a ring
  // A nonzero stall ends the wait early when no completion arrives for that
  // many cycles, so a stuck run fails long before its timeout
  static task automatic wait_completions(input logic [AXI_ADDR_W-1:0] base,
                                         input int unsigned count, input longint timeout,
                                         input string what, input longint stall = 0);
    longint start;
    longint last_seen;
    int unsigned seen;
    start = cycle;
    last_seen = cycle;
    seen = 0;
    while (seen < count) begin
      logic [127:0] entry;
      entry = peek128(base + 16 * seen);
      if (entry[(base==RX_CPL_BASE)?39 : 63]) begin
        seen++;
        last_seen = cycle;
      end else begin
        repeat (64) @(posedge clk);
        if (cycle - start > timeout) begin
          fail($sformatf("%s: %0d of %0d completions after %0d cycles", what, seen, count, timeout
               ));
          return;
        end
        if (stall != 0 && cycle - last_seen > stall) begin
          fail($sformatf("%s: %0d of %0d completions, none for %0d cycles", what, seen, count, stall
               ));
          return;
        end
      end
    end
    progress($sformatf("%s: %0d completions", what, count));
  endtask

  // Dump host memory for the checks run after the test
  static function automatic void dump_region(input string name, input logic [AXI_ADDR_W-1:0] addr,
                                             input int unsigned len);
    int fd;
    fd = $fopen({out_dir, "/", name}, "w");
    $fwrite(fd, "%h %0d\n", addr, len);
    for (int i = 0; i < len; i++) begin
      $fwrite(fd, "%02h", u_mem.peek_byte(addr + i));
      if (i % 64 == 63) $fwrite(fd, "\n");
    end
    $fwrite(fd, "\n");
    $fclose(fd);
  endfunction

  static function automatic void write_info(input string text);
    int fd;
    fd = $fopen({out_dir, "/tb_info.txt"}, "a");
    $fwrite(fd, "%s\n", text);
    $fclose(fd);
  endfunction

  // Wait for the block to send count PSDUs
  static task automatic wait_psdus(input int unsigned count, input longint timeout,
                                   input string what);
    longint start;
    start = cycle;
    while (u_phy.psdus_sent < count) begin
      @(posedge clk);
      if (cycle - start > timeout) begin
        fail($sformatf(
             "%s: %0d of %0d PSDUs sent after %0d cycles", what, u_phy.psdus_sent, count, timeout));
        return;
      end
    end
  endtask

endclass

// Serve register requests in order
initial begin : reg_driver
  forever begin
    reg_request_t request;
    reg_result_t  result;
    wait (reg_requests_posted != reg_requests_taken);
    request = reg_request_q.pop_front();
    reg_requests_taken++;
    if (request.write) host_api::reg_bus_write(request, result);
    else host_api::reg_bus_read(request, result);
    reg_results[reg_requests_done] = result;
    reg_requests_done++;
  end
end

task automatic apply_reset(input int unsigned cycles);
  host_api::apply_reset(cycles);
endtask

task automatic reg_write_resp(input logic [15:0] addr, input logic [31:0] data,
                              output axi_resp_e resp, input logic [3:0] strb = 4'hF);
  host_api::reg_write_resp(addr, data, resp, strb);
endtask

task automatic reg_read_resp(input logic [15:0] addr, output logic [31:0] data,
                             output axi_resp_e resp);
  host_api::reg_read_resp(addr, data, resp);
endtask

task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
  host_api::reg_write(addr, data);
endtask

task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
  host_api::reg_read(addr, data);
endtask

function automatic logic [15:0] ring_host_reg(input int unsigned ring);
  return host_api::ring_host_reg(ring);
endfunction

task automatic table_write(input table_e table_id, input int unsigned index,
                           input logic [127:0] data);
  host_api::table_write(table_id, index, data);
endtask

task automatic table_read(input table_e table_id, input int unsigned index,
                          output logic [127:0] data);
  host_api::table_read(table_id, index, data);
endtask

task automatic ring_setup(input int unsigned ring, input logic [AXI_ADDR_W-1:0] base,
                          input int unsigned size_exp);
  host_api::ring_setup(ring, base, size_exp);
endtask

// Frame lifetime of a category ring, in its own register
task automatic ring_lifetime_setup(input ac_e ac, input logic [15:0] lifetime_us);
  reg_write(REG_RING_LIFETIME + 16'(4 * ac), 32'(lifetime_us));
endtask

task automatic station_setup(input int unsigned index, input logic [47:0] addr,
                             input phy_rate_t rate, input max_mpdu_e max_mpdu, input bit amsdu_ok);
  host_api::station_setup(index, addr, rate, max_mpdu, amsdu_ok);
endtask

task automatic rx_session_setup(input int unsigned index, input int unsigned station,
                                input logic [3:0] tid, input logic [11:0] ssn,
                                input logic [15:0] hole_timeout_us);
  host_api::rx_session_setup(index, station, tid, ssn, hole_timeout_us);
endtask

task automatic tx_session_setup(input int unsigned index, input int unsigned station,
                                input logic [3:0] tid, input logic [11:0] ssn);
  host_api::tx_session_setup(index, station, tid, ssn);
endtask

task automatic basic_setup(input logic [31:0] ctrl);
  host_api::basic_setup(ctrl);
endtask

task automatic rx_rings_setup(input int unsigned size_exp, input int unsigned count);
  host_api::rx_rings_setup(size_exp, count);
endtask

function automatic void write_desc(input logic [AXI_ADDR_W-1:0] base, input int unsigned size_exp,
                                   input int unsigned index, input tx_desc_t desc);
  host_api::write_desc(base, size_exp, index, desc);
endfunction

function automatic tx_desc_t make_desc(
    input int unsigned station, input logic [3:0] tid, input logic [AXI_ADDR_W-1:0] buf_addr,
    input int unsigned len, input logic [31:0] cookie, input bit ht_control);
  return host_api::make_desc(station, tid, buf_addr, len, cookie, ht_control);
endfunction

function automatic logic [127:0] peek128(input logic [AXI_ADDR_W-1:0] addr);
  return host_api::peek128(addr);
endfunction

task automatic wait_completions(input logic [AXI_ADDR_W-1:0] base, input int unsigned count,
                                input longint timeout, input string what, input longint stall = 0);
  host_api::wait_completions(base, count, timeout, what, stall);
endtask

function automatic void dump_region(input string name, input logic [AXI_ADDR_W-1:0] addr,
                                    input int unsigned len);
  host_api::dump_region(name, addr, len);
endfunction

function automatic void write_info(input string text);
  host_api::write_info(text);
endfunction

task automatic wait_psdus(input int unsigned count, input longint timeout, input string what);
  host_api::wait_psdus(count, timeout, what);
endtask
