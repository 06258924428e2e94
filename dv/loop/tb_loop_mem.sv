// Loopback host memory

module tb_loop_mem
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

  typedef struct {
    axi_ax_t   ax;
    longint    due;
    axi_resp_e resp;
  } burst_t;

  logic [AXI_DATA_W-1:0] words[logic [AXI_ADDR_W-1:0]];

  // Latency, readiness and error knobs
  int unsigned latency_min = 8;
  int unsigned latency_max = 64;
  int unsigned ready_percent = 80;
  int unsigned error_reads_min = 0;
  int unsigned error_reads_max = 0;
  int log_fd = 0;
  string name = "mem";

  int unsigned reads_taken = 0;
  int unsigned writes_taken = 0;
  int unsigned read_errors_sent = 0;
  int unsigned protocol_errors = 0;
  int unsigned outstanding_reads = 0;
  longint next_error_read = -1;
  bit error_armed = 1'b0;
  longint cycle = 0;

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

  function automatic logic [7:0] peek_byte(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] word;
    word = words.exists(word_of(addr)) ? words[word_of(addr)] : '0;
    return word[8*(addr%BEAT_BYTES)+:8];
  endfunction

  function automatic void poke_byte(input logic [AXI_ADDR_W-1:0] addr, input logic [7:0] value);
    logic [AXI_DATA_W-1:0] word;
    word = words.exists(word_of(addr)) ? words[word_of(addr)] : '0;
    word[8*(addr%BEAT_BYTES)+:8] = value;
    words[word_of(addr)] = word;
  endfunction

  function automatic logic [127:0] peek128(input logic [AXI_ADDR_W-1:0] addr);
    logic [127:0] value;
    for (int i = 0; i < 16; i++) value[8*i+:8] = peek_byte(addr + i);
    return value;
  endfunction

  function automatic void poke128(input logic [AXI_ADDR_W-1:0] addr, input logic [127:0] value);
    for (int i = 0; i < 16; i++) poke_byte(addr + i, value[8*i+:8]);
  endfunction

  function automatic void protocol_error(input string what);
    protocol_errors++;
    $display("[%0d] %s: protocol error: %s", cycle, name, what);
  endfunction

  // Arm one SLVERR after a drawn number of reads, for the next buffer data read
  function automatic axi_resp_e read_resp(input axi_ax_t ax);
    if (error_reads_max == 0) return AXI_RESP_OKAY;
    if (next_error_read < 0) next_error_read = $urandom_range(error_reads_max, error_reads_min);
    if (reads_taken >= next_error_read) begin
      error_armed = 1'b1;
      next_error_read += $urandom_range(error_reads_max, error_reads_min);
    end
    if (error_armed && ax.id == AXI_ID_TX_DATA) begin
      error_armed = 1'b0;
      read_errors_sent++;
      if (log_fd != 0) $fwrite(log_fd, "SLVERR %s %0d %h %0d\n", name, cycle, ax.addr, ax.len);
      return AXI_RESP_SLVERR;
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic void check_burst(input axi_ax_t ax, input string dir);
    longint unsigned last;
    last = ax.addr + (longint'(ax.len) + 1) * BEAT_BYTES - 1;
    if (ax.burst != 2'b01) protocol_error($sformatf("%s burst type %0d", dir, ax.burst));
    if (ax.size != 3'($clog2(BEAT_BYTES))) protocol_error($sformatf("%s size %0d", dir, ax.size));
    if (ax.len > 8'd15) protocol_error($sformatf("%s burst of %0d beats", dir, ax.len + 1));
    if ((ax.addr >> 12) != (last >> 12)) protocol_error($sformatf("%s at %h crosses 4 KB", dir, ax.addr));
    if (ax.addr % BEAT_BYTES != 0) protocol_error($sformatf("%s at %h not aligned", dir, ax.addr));
  endfunction

  always_ff @(posedge clk) cycle <= cycle + 1;

  function automatic void report(input string mode);
    $display("[%0d] %s: %s: %0d reads, %0d answered SLVERR, %0d writes", cycle, mode, name,
             reads_taken, read_errors_sent, writes_taken);
  endfunction

  initial begin
    mem_mac_aw_ready = 1'b0;
    mem_mac_w_ready = 1'b0;
    mem_mac_ar_ready = 1'b0;
    mem_mac_b_valid = 1'b0;
    mem_mac_b = '0;
    mem_mac_r_valid = 1'b0;
    mem_mac_r = '0;
  end

  // Take addresses and write data
  task automatic take_requests();
    if (mac_mem_ar_valid && mem_mac_ar_ready) begin
      burst_t burst;
      check_burst(mac_mem_ar, "read");
      burst.ax = mac_mem_ar;
      burst.due = cycle + longint'($urandom_range(latency_max, latency_min));
      burst.resp = read_resp(mac_mem_ar);
      read_q[mac_mem_ar.id].push_back(burst);
      reads_taken++;
      outstanding_reads++;
      if (outstanding_reads > 32) protocol_error("more than 32 reads outstanding");
    end
    if (mac_mem_aw_valid && mem_mac_aw_ready) begin
      burst_t burst;
      check_burst(mac_mem_aw, "write");
      burst.ax = mac_mem_aw;
      burst.due = 0;
      burst.resp = AXI_RESP_OKAY;
      write_addr_q.push_back(burst);
      writes_taken++;
    end
    if (mac_mem_w_valid && mem_mac_w_ready) write_data_q.push_back(mac_mem_w);
  endtask

  // Apply write beats in address order
  task automatic apply_writes();
    while (write_addr_q.size() != 0 && write_data_q.size() != 0) begin
      axi_w_t beat;
      logic [AXI_ADDR_W-1:0] addr;
      beat = write_data_q.pop_front();
      addr = write_addr_q[0].ax.addr + beat_index * BEAT_BYTES;
      for (int i = 0; i < BEAT_BYTES; i++) if (beat.strb[i]) poke_byte(addr + i, beat.data[8*i+:8]);
      if (beat.last != (beat_index == write_addr_q[0].ax.len)) protocol_error("WLAST misplaced");
      if (beat_index == write_addr_q[0].ax.len) begin
        burst_t burst;
        burst = write_addr_q.pop_front();
        burst.due = cycle + longint'($urandom_range(latency_max / 2, 2));
        write_resp_q[burst.ax.id].push_back(burst);
        beat_index = 0;
      end else begin
        beat_index++;
      end
    end
  endtask

  // Answer writes in order per ID
  task automatic answer_writes();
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
  endtask

  // Answer reads in order per ID, one burst at a time
  task automatic answer_reads();
    if (mem_mac_r_valid && !mac_mem_r_ready) protocol_error("RREADY low while RVALID is high");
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
      if (active_read_id >= 0 && $urandom_range(99) >= 10) begin
        burst_t burst;
        logic [AXI_ADDR_W-1:0] addr;
        burst = read_q[active_read_id][0];
        addr  = burst.ax.addr + active_read_beat * BEAT_BYTES;
        mem_mac_r_valid <= 1'b1;
        mem_mac_r.id <= burst.ax.id;
        mem_mac_r.resp <= burst.resp;
        mem_mac_r.data <= words.exists(word_of(addr)) ? words[word_of(addr)] : '0;
        mem_mac_r.last <= (active_read_beat == burst.ax.len);
        if (active_read_beat == burst.ax.len) begin
          void'(read_q[active_read_id].pop_front());
          active_read_id = -1;
          outstanding_reads--;
        end else begin
          active_read_beat++;
        end
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < ID_NUM; id++) begin
        read_q[id].delete();
        write_resp_q[id].delete();
      end
      write_addr_q.delete();
      write_data_q.delete();
      beat_index = 0;
      active_read_id = -1;
      outstanding_reads = 0;
      mem_mac_aw_ready <= 1'b0;
      mem_mac_w_ready <= 1'b0;
      mem_mac_ar_ready <= 1'b0;
      mem_mac_b_valid <= 1'b0;
      mem_mac_r_valid <= 1'b0;
    end else begin
      take_requests();
      apply_writes();
      answer_writes();
      answer_reads();
      mem_mac_aw_ready <= $urandom_range(99) < ready_percent;
      mem_mac_w_ready  <= $urandom_range(99) < ready_percent;
      mem_mac_ar_ready <= $urandom_range(99) < ready_percent;
    end
  end

endmodule
