// Host memory model

module tb_axi_mem
  import clm_pkg::*;
(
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
    input  logic    mac_mem_r_ready
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned ID_NUM = 2 ** AXI_ID_W;
  localparam int unsigned MAX_OUTSTANDING_READS = 32;

  typedef struct {
    axi_ax_t   ax;
    longint    due;
    axi_resp_e resp;
  } burst_t;

  // Memory, 16-octet words
  logic [AXI_DATA_W-1:0] words[logic [AXI_ADDR_W-1:0]];

  // Knobs
  int unsigned latency_min = 8;
  int unsigned latency_max = 64;
  int unsigned ready_percent = 80;
  int unsigned rvalid_gap_percent = 10;
  int unsigned error_per_mille = 0;
  axi_resp_e error_resp = AXI_RESP_SLVERR;
  logic [AXI_ADDR_W-1:0] error_lo = '1;
  logic [AXI_ADDR_W-1:0] error_hi = '0;

  // Read bursts that start inside this range are answered after slow_latency cycles
  logic [AXI_ADDR_W-1:0] slow_lo = '1;
  logic [AXI_ADDR_W-1:0] slow_hi = '0;
  int unsigned slow_latency = 0;

  // Every read burst answered exactly this many cycles after its address, when nonzero
  int unsigned fixed_latency = 0;

  // Read error ranges answered beat by beat, so one descriptor or ring entry
  // of a longer burst can fail alone
  typedef struct {
    logic [AXI_ADDR_W-1:0] lo;
    logic [AXI_ADDR_W-1:0] hi;
    axi_resp_e             resp;
  } error_range_t;
  error_range_t beat_errors[$];

  // Read bursts that met each error range, by the range's first address
  int unsigned error_bursts[logic [AXI_ADDR_W-1:0]];

  // Statistics and protocol errors
  int unsigned reads_taken = 0;
  int unsigned writes_taken = 0;
  int unsigned read_errors_sent = 0;
  int unsigned protocol_errors = 0;
  int unsigned dropped_at_reset = 0;
  int unsigned outstanding_reads = 0;
  int unsigned max_outstanding_reads = 0;
  longint cycle = 0;
  int log_fd = 0;

  burst_t read_q[ID_NUM][$];
  burst_t write_addr_q[$];
  axi_w_t write_data_q[$];
  burst_t write_resp_q[ID_NUM][$];
  int unsigned beat_index = 0;
  int active_read_id = -1;
  int unsigned active_read_beat = 0;

  function automatic logic [AXI_ADDR_W-1:0] word_of(input logic [AXI_ADDR_W-1:0] addr);
    return addr >> $clog2(BEAT_BYTES);
  endfunction

  // Byte access for the testbench. The bodies are static methods, because a
  // class method is compiled once and a module function is inlined at every
  // call site.
  class memory_access;
    static function automatic logic [7:0] peek_byte(input logic [AXI_ADDR_W-1:0] addr);
      logic [AXI_DATA_W-1:0] word;
      word = words.exists(word_of(addr)) ? words[word_of(addr)] : '0;
      return word[8*(addr%BEAT_BYTES)+:8];
    endfunction

    static function automatic void poke_byte(input logic [AXI_ADDR_W-1:0] addr,
                                             input logic [7:0] value);
      logic [AXI_DATA_W-1:0] word;
      word = words.exists(word_of(addr)) ? words[word_of(addr)] : '0;
      word[8*(addr%BEAT_BYTES)+:8] = value;
      words[word_of(addr)] = word;
    endfunction

    static function automatic void poke_word32(input logic [AXI_ADDR_W-1:0] addr,
                                               input logic [31:0] value);
      for (int i = 0; i < 4; i++) poke_byte(addr + i, value[8*i+:8]);
    endfunction

    static function automatic logic [31:0] peek_word32(input logic [AXI_ADDR_W-1:0] addr);
      logic [31:0] value;
      for (int i = 0; i < 4; i++) value[8*i+:8] = peek_byte(addr + i);
      return value;
    endfunction
  endclass

  function automatic logic [7:0] peek_byte(input logic [AXI_ADDR_W-1:0] addr);
    return memory_access::peek_byte(addr);
  endfunction

  function automatic void poke_byte(input logic [AXI_ADDR_W-1:0] addr, input logic [7:0] value);
    memory_access::poke_byte(addr, value);
  endfunction

  function automatic void poke_word32(input logic [AXI_ADDR_W-1:0] addr, input logic [31:0] value);
    memory_access::poke_word32(addr, value);
  endfunction

  function automatic logic [31:0] peek_word32(input logic [AXI_ADDR_W-1:0] addr);
    return memory_access::peek_word32(addr);
  endfunction

  function automatic void set_error_range(input logic [AXI_ADDR_W-1:0] lo,
                                          input logic [AXI_ADDR_W-1:0] hi, input axi_resp_e resp);
    error_lo   = lo;
    error_hi   = hi;
    error_resp = resp;
  endfunction

  function automatic void protocol_error(input string what);
    protocol_errors++;
    $display("[%0d] host memory: protocol error: %s", cycle, what);
  endfunction

  function automatic void add_read_error(input logic [AXI_ADDR_W-1:0] lo,
                                         input logic [AXI_ADDR_W-1:0] hi, input axi_resp_e resp);
    error_range_t range;
    range.lo = lo;
    range.hi = hi;
    range.resp = resp;
    beat_errors.push_back(range);
  endfunction

  function automatic void clear_read_errors();
    beat_errors.delete();
  endfunction

  function automatic int unsigned error_bursts_at(input logic [AXI_ADDR_W-1:0] lo);
    return error_bursts.exists(lo) ? error_bursts[lo] : 0;
  endfunction

  // Count a read burst against every error range it touches
  function automatic void note_error_burst(input axi_ax_t ax);
    longint unsigned first;
    longint unsigned last;
    first = ax.addr;
    last  = ax.addr + (longint'(ax.len) + 1) * BEAT_BYTES - 1;
    foreach (beat_errors[i]) begin
      if (first <= beat_errors[i].hi && last >= beat_errors[i].lo) begin
        error_bursts[beat_errors[i].lo] = error_bursts_at(beat_errors[i].lo) + 1;
      end
    end
  endfunction

  function automatic axi_resp_e beat_resp(input logic [AXI_ADDR_W-1:0] addr);
    foreach (beat_errors[i]) begin
      if (addr >= beat_errors[i].lo && addr <= beat_errors[i].hi) return beat_errors[i].resp;
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic axi_resp_e pick_resp(input logic [AXI_ADDR_W-1:0] addr);
    if (addr >= error_lo && addr <= error_hi) return error_resp;
    if (error_per_mille != 0 && $urandom_range(999) < error_per_mille) return error_resp;
    return AXI_RESP_OKAY;
  endfunction

  // Check a burst against the interface rules
  function automatic void check_burst(input axi_ax_t ax, input string dir);
    longint unsigned first;
    longint unsigned last;
    first = ax.addr;
    last  = ax.addr + (longint'(ax.len) + 1) * BEAT_BYTES - 1;
    if (ax.burst != 2'b01)
      protocol_error($sformatf("%s burst type %0d is not INCR", dir, ax.burst));
    if (ax.size != 3'($clog2(BEAT_BYTES))) protocol_error($sformatf("%s size %0d", dir, ax.size));
    if (ax.len > 8'd15) protocol_error($sformatf("%s burst of %0d beats", dir, ax.len + 1));
    if ((first >> 12) != (last >> 12))
      protocol_error($sformatf("%s burst at %h crosses 4 KB", dir, ax.addr));
    if (ax.addr % BEAT_BYTES != 0)
      protocol_error($sformatf("%s address %h not aligned", dir, ax.addr));
  endfunction

  // Drop everything in flight at reset, as the interconnect reset does
  function automatic void drop_in_flight();
    int unsigned count;
    count = write_addr_q.size();
    for (int id = 0; id < ID_NUM; id++) count += read_q[id].size() + write_resp_q[id].size();
    dropped_at_reset += count;
    for (int id = 0; id < ID_NUM; id++) begin
      read_q[id].delete();
      write_resp_q[id].delete();
    end
    write_addr_q.delete();
    write_data_q.delete();
    beat_index = 0;
    active_read_id = -1;
    active_read_beat = 0;
    outstanding_reads = 0;
  endfunction

  always_ff @(posedge clk) cycle <= cycle + 1;

  // Drive idle before the first reset
  initial begin
    mem_mac_aw_ready = 1'b0;
    mem_mac_w_ready = 1'b0;
    mem_mac_ar_ready = 1'b0;
    mem_mac_b_valid = 1'b0;
    mem_mac_b = '0;
    mem_mac_r_valid = 1'b0;
    mem_mac_r = '0;
  end

  // Reset and handshakes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_in_flight();
      mem_mac_aw_ready <= 1'b0;
      mem_mac_w_ready <= 1'b0;
      mem_mac_ar_ready <= 1'b0;
      mem_mac_b_valid <= 1'b0;
      mem_mac_b <= '0;
      mem_mac_r_valid <= 1'b0;
      mem_mac_r <= '0;
    end else begin
      // Take read addresses
      if (mac_mem_ar_valid && mem_mac_ar_ready) begin
        burst_t burst;
        check_burst(mac_mem_ar, "read");
        burst.ax   = mac_mem_ar;
        burst.due  = cycle + longint'($urandom_range(latency_max, latency_min));
        if (mac_mem_ar.addr >= slow_lo && mac_mem_ar.addr <= slow_hi) begin
          burst.due = cycle + longint'(slow_latency);
        end
        // The beat is driven in the edge after due, so count one edge less
        if (fixed_latency != 0) burst.due = cycle + longint'(fixed_latency) - 1;
        burst.resp = pick_resp(mac_mem_ar.addr);
        read_q[mac_mem_ar.id].push_back(burst);
        reads_taken++;
        outstanding_reads++;
        if (outstanding_reads > max_outstanding_reads) max_outstanding_reads = outstanding_reads;
        if (outstanding_reads > MAX_OUTSTANDING_READS)
          protocol_error("more than 32 reads outstanding");
      end

      // Take write addresses
      if (mac_mem_aw_valid && mem_mac_aw_ready) begin
        burst_t burst;
        check_burst(mac_mem_aw, "write");
        burst.ax   = mac_mem_aw;
        burst.due  = 0;
        burst.resp = pick_resp(mac_mem_aw.addr);
        write_addr_q.push_back(burst);
        writes_taken++;
      end

      // Take write data, which may come ahead of its address
      if (mac_mem_w_valid && mem_mac_w_ready) write_data_q.push_back(mac_mem_w);

      // Apply write beats to their bursts in address order
      while (write_addr_q.size() != 0 && write_data_q.size() != 0) begin
        burst_t burst;
        axi_w_t beat;
        logic [AXI_ADDR_W-1:0] addr;
        burst = write_addr_q[0];
        beat  = write_data_q.pop_front();
        addr  = burst.ax.addr + beat_index * BEAT_BYTES;
        if (burst.resp == AXI_RESP_OKAY) begin
          for (int i = 0; i < BEAT_BYTES; i++) begin
            if (beat.strb[i]) poke_byte(addr + i, beat.data[8*i+:8]);
          end
        end
        if (log_fd != 0) begin
          $fwrite(log_fd, "W %0d %0d %h %h %h\n", cycle, burst.ax.id, addr, beat.strb, beat.data);
        end
        if (beat.last != (beat_index == burst.ax.len)) begin
          protocol_error($sformatf(
                         "WLAST %0d on beat %0d of %0d", beat.last, beat_index, burst.ax.len + 1));
        end
        if (beat_index == burst.ax.len) begin
          burst.due = cycle + longint'($urandom_range(latency_max / 2, 2));
          write_resp_q[burst.ax.id].push_back(burst);
          void'(write_addr_q.pop_front());
          beat_index = 0;
        end else begin
          beat_index++;
        end
      end

      // Answer writes, in order per ID
      if (mem_mac_b_valid && mac_mem_b_ready) mem_mac_b_valid <= 1'b0;
      if (!mem_mac_b_valid || mac_mem_b_ready) begin
        mem_mac_b_valid <= 1'b0;
        for (int id = 0; id < ID_NUM; id++) begin
          if (write_resp_q[id].size() != 0 && write_resp_q[id][0].due <= cycle) begin
            burst_t burst;
            burst = write_resp_q[id].pop_front();
            mem_mac_b_valid <= 1'b1;
            mem_mac_b.id <= burst.ax.id;
            mem_mac_b.resp <= burst.resp;
            break;
          end
        end
      end

      // Answer reads, in order per ID, one whole burst at a time
      if (mem_mac_r_valid && !mac_mem_r_ready) begin
        protocol_error("RREADY low while RVALID is high");
      end
      if (!mem_mac_r_valid || mac_mem_r_ready) begin
        mem_mac_r_valid <= 1'b0;
        if (active_read_id < 0) begin
          for (int id = 0; id < ID_NUM; id++) begin
            if (read_q[id].size() != 0 && read_q[id][0].due <= cycle) begin
              active_read_id   = id;
              active_read_beat = 0;
              break;
            end
          end
        end
        if (active_read_id >= 0 && $urandom_range(99) >= rvalid_gap_percent) begin
          burst_t burst;
          logic [AXI_ADDR_W-1:0] addr;
          burst = read_q[active_read_id][0];
          addr  = burst.ax.addr + active_read_beat * BEAT_BYTES;
          mem_mac_r_valid <= 1'b1;
          mem_mac_r.id <= burst.ax.id;
          mem_mac_r.resp <= (burst.resp != AXI_RESP_OKAY) ? burst.resp : beat_resp(addr);
          mem_mac_r.data <= words.exists(word_of(addr)) ? words[word_of(addr)] : '0;
          mem_mac_r.last <= (active_read_beat == burst.ax.len);
          if (burst.resp != AXI_RESP_OKAY && active_read_beat == 0) read_errors_sent++;
          if (active_read_beat == 0) note_error_burst(burst.ax);
          if (active_read_beat == burst.ax.len) begin
            void'(read_q[active_read_id].pop_front());
            active_read_id = -1;
            outstanding_reads--;
          end else begin
            active_read_beat++;
          end
        end
      end

      // Draw the ready levels for the next cycle
      mem_mac_aw_ready <= $urandom_range(99) < ready_percent;
      mem_mac_w_ready  <= $urandom_range(99) < ready_percent;
      mem_mac_ar_ready <= $urandom_range(99) < ready_percent;
    end
  end

endmodule
