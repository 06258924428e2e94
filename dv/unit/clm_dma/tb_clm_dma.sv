// Host DMA unit test

module tb_clm_dma
  import clm_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
);

  // Completion length counts the MPDU without its FCS
  function automatic logic [MPDU_LEN_W-1:0] body_octets(input logic [MPDU_LEN_W-1:0] length);
    return (length > MPDU_LEN_W'(FCS_LEN)) ? length - MPDU_LEN_W'(FCS_LEN) : '0;
  endfunction


  localparam int unsigned WATCHDOG = 600000;
  localparam int unsigned READS_MAX = 32;
  // Cycles per 64-octet MSDU at the peak PHY rate, as 80-octet A-MSDU subframes
  localparam int unsigned CYCLES_PER_MSDU_PEAK = SMALL_BUILD ? 236 : 59;
  localparam int unsigned PEAK_LATENCY = 1280;

  // Host memory map of the test
  localparam logic [39:0] RING_BE_BASE = 40'h00_1000_0000;
  localparam logic [39:0] RING_VI_BASE = 40'h00_E000_0000;
  localparam logic [39:0] RING_VO_BASE = 40'h00_1002_0000;
  localparam logic [39:0] RING_S0_BASE = 40'h00_1001_0000;
  localparam logic [39:0] TX_CPL_BASE = 40'h00_2000_0000;
  localparam logic [39:0] RX_BUF_BASE = 40'h00_3000_0000;
  localparam logic [39:0] RX_CPL_BASE = 40'h00_4000_0000;
  localparam logic [39:0] DATA_BASE = 40'h00_5000_0000;
  localparam logic [39:0] RX_DATA_BASE = 40'h00_6000_0000;
  localparam logic [39:0] SLVERR_BASE = 40'h00_E000_0000;
  localparam logic [39:0] DECERR_BASE = 40'h00_F000_0000;
  localparam logic [39:0] ERR_SIZE = 40'h00_0100_0000;
  localparam int unsigned RX_BUF_SIZE = 4096;
  localparam int unsigned RX_BUF_STRIDE = 'h4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_clm_dma watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Stop at the first error when run as a mutant check
  bit stop_on_error = $test$plusargs("stop_on_error");
  always @(posedge clk) begin
    if (stop_on_error && errors != 0) $fatal(1, "stopped at the first error");
  end

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // DUT ports
  cfg_t                            reg_all_cfg;
  logic                            reg_dma_tbl_wr_valid;
  logic                            dma_reg_tbl_wr_ready;
  tbl_wr_t                         reg_dma_tbl_wr;
  logic                            reg_dma_tbl_rd_valid;
  logic                            dma_reg_tbl_rd_ready;
  logic         [ TBL_INDEX_W-1:0] reg_dma_tbl_rd_index;
  logic                            dma_reg_tbl_rd_valid;
  logic         [  TBL_DATA_W-1:0] dma_reg_tbl_rd_data;
  logic                            reg_dma_doorbell_valid;
  logic         [      RING_W-1:0] reg_dma_doorbell_ring;
  logic         [RING_INDEX_W-1:0] reg_dma_doorbell_index;
  logic         [    DMA_EV_W-1:0] dma_reg_event;
  logic         [      RING_W-1:0] dma_reg_err_ring;
  logic                            dma_ca_qevent_valid;
  queue_event_t                    dma_ca_qevent;
  logic                            dma_ring_restart_valid;
  logic                      [1:0] dma_ring_restart_ring;
  logic           [RING_EPOCH_W-1:0] dma_ring_restart_epoch;

  // Follow the restarts of each category ring, as the scoreboard does
  logic           [RING_EPOCH_W-1:0] ring_epoch              [AC_NUM];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (ring_epoch[r]) ring_epoch[r] <= '0;
    end else if (dma_ring_restart_valid) begin
      ring_epoch[dma_ring_restart_ring] <= dma_ring_restart_epoch;
    end
  end

  function automatic tx_cpl_req_t with_epoch(input tx_cpl_req_t c);
    tx_cpl_req_t r;
    r = c;
    if (!c.txq.is_session) r.ring_epoch = ring_epoch[c.txq.session[1:0]];
    return r;
  endfunction
  logic                            agg_dma_desc_req_valid;
  logic                            dma_agg_desc_req_ready;
  desc_req_t                       agg_dma_desc_req;
  logic                            dma_agg_desc_valid;
  logic                            agg_dma_desc_ready;
  desc_rsp_t                       dma_agg_desc;
  logic                            agg_dma_data_req_valid;
  logic                            dma_agg_data_req_ready;
  data_req_t                       agg_dma_data_req;
  logic                            dma_agg_data_valid;
  logic                            agg_dma_data_ready;
  data_rsp_t                       dma_agg_data;
  logic                            tba_dma_cpl_valid;
  logic                            dma_tba_cpl_ready;
  tx_cpl_req_t                     tba_dma_cpl;
  logic                            dma_dag_buf_avail;
  logic                            dag_dma_buf_take;
  logic                            dag_dma_buf_return;
  logic                            stg_dma_rx_valid;
  logic                            dma_stg_rx_ready;
  logic         [            63:0] stg_dma_rx_data;
  rx_stage_info_t                  stg_dma_rx_info;
  dma_err_event_t                  dma_reg_err_event;
  logic                            dma_reg_cnt_rx_valid;
  cnt_rx_event_t                   dma_reg_cnt_rx;
  logic                            reg_dma_cnt_rx_ready = 1'b1;
  logic                            dma_reg_cnt_mic_short;
  logic                            stg_dma_rx_last;
  logic                            stg_dma_rx_error;
  logic                            dma_ror_result_valid;
  logic                            ror_dma_result_ready;
  logic                            ror_ready_q;
  ror_result_t                     dma_ror_result;
  ror_key_t                        dma_ror_result_key;
  logic                            dma_cry_rx_valid;
  clm_crypto_pkg::cry_in_t         dma_cry_rx;
  logic                            dma_cry_rx_ready;
  logic                            dma_cry_replay_valid;
  clm_crypto_pkg::replay_req_t     dma_cry_replay;
  logic                            ror_dma_release_valid;
  logic                            dma_ror_release_ready;
  rx_cpl_t                         ror_dma_release;
  logic                            mac_mem_aw_valid;
  axi_ax_t                         mac_mem_aw;
  logic                            mem_mac_aw_ready;
  logic                            mac_mem_w_valid;
  axi_w_t                          mac_mem_w;
  logic                            mem_mac_w_ready;
  logic                            mem_mac_b_valid;
  axi_b_t                          mem_mac_b;
  logic                            mac_mem_b_ready;
  logic                            mac_mem_ar_valid;
  axi_ax_t                         mac_mem_ar;
  logic                            mem_mac_ar_ready;
  logic                            mem_mac_r_valid;
  axi_r_t                          mem_mac_r;
  logic                            mac_mem_r_ready;

  clm_dma #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_all_cfg(reg_all_cfg),
      .reg_dma_tbl_wr_valid(reg_dma_tbl_wr_valid),
      .dma_reg_tbl_wr_ready(dma_reg_tbl_wr_ready),
      .reg_dma_tbl_wr(reg_dma_tbl_wr),
      .reg_dma_tbl_rd_valid(reg_dma_tbl_rd_valid),
      .dma_reg_tbl_rd_ready(dma_reg_tbl_rd_ready),
      .reg_dma_tbl_rd_index(reg_dma_tbl_rd_index),
      .dma_reg_tbl_rd_valid(dma_reg_tbl_rd_valid),
      .dma_reg_tbl_rd_data(dma_reg_tbl_rd_data),
      .reg_dma_doorbell_valid(reg_dma_doorbell_valid),
      .reg_dma_doorbell_ring(reg_dma_doorbell_ring),
      .reg_dma_doorbell_index(reg_dma_doorbell_index),
      .dma_reg_event(dma_reg_event),
      .dma_reg_err_ring(dma_reg_err_ring),
      .dma_reg_err_event(dma_reg_err_event),
      .dma_reg_cnt_rx_valid(dma_reg_cnt_rx_valid),
      .dma_reg_cnt_rx(dma_reg_cnt_rx),
      .reg_dma_cnt_rx_ready(reg_dma_cnt_rx_ready),
      .dma_reg_cnt_mic_short(dma_reg_cnt_mic_short),
      .dma_ca_qevent_valid(dma_ca_qevent_valid),
      .dma_ca_qevent(dma_ca_qevent),
      .dma_ring_restart_valid(dma_ring_restart_valid),
      .dma_ring_restart_ring(dma_ring_restart_ring),
      .dma_ring_restart_epoch(dma_ring_restart_epoch),
      .agg_dma_desc_req_valid(agg_dma_desc_req_valid),
      .dma_agg_desc_req_ready(dma_agg_desc_req_ready),
      .agg_dma_desc_req(agg_dma_desc_req),
      .dma_agg_desc_valid(dma_agg_desc_valid),
      .agg_dma_desc_ready(agg_dma_desc_ready),
      .dma_agg_desc(dma_agg_desc),
      .agg_dma_data_req_valid(agg_dma_data_req_valid),
      .dma_agg_data_req_ready(dma_agg_data_req_ready),
      .agg_dma_data_req(agg_dma_data_req),
      .dma_agg_data_valid(dma_agg_data_valid),
      .agg_dma_data_ready(agg_dma_data_ready),
      .dma_agg_data(dma_agg_data),
      .tba_dma_cpl_valid(tba_dma_cpl_valid),
      .dma_tba_cpl_ready(dma_tba_cpl_ready),
      .tba_dma_cpl(tba_dma_cpl),
      .dma_dag_buf_avail(dma_dag_buf_avail),
      .dag_dma_buf_take(dag_dma_buf_take),
      .dag_dma_buf_return(dag_dma_buf_return),
      .stg_dma_rx_valid(stg_dma_rx_valid),
      .dma_stg_rx_ready(dma_stg_rx_ready),
      .stg_dma_rx_data(stg_dma_rx_data),
      .stg_dma_rx_info(stg_dma_rx_info),
      .stg_dma_rx_last(stg_dma_rx_last),
      .stg_dma_rx_error(stg_dma_rx_error),
      .dma_cry_rx_valid(dma_cry_rx_valid),
      .cry_dma_rx_ready(1'b0),
      .dma_cry_rx(dma_cry_rx),
      .cry_dma_rx_valid(1'b0),
      .dma_cry_rx_ready(dma_cry_rx_ready),
      .cry_dma_rx('0),
      .dma_cry_key_station(),
      .cry_dma_key_valid(2'b00),
      .cry_dma_group_key_valid(1'b0),
      .dma_cry_replay_valid(dma_cry_replay_valid),
      .cry_dma_replay_ready(1'b0),
      .dma_cry_replay(dma_cry_replay),
      .cry_dma_replay_answer_valid(1'b0),
      .cry_dma_replay_answer(clm_crypto_pkg::REPLAY_PASS),
      .dma_ror_result_valid(dma_ror_result_valid),
      .ror_dma_result_ready(ror_dma_result_ready),
      .dma_ror_result(dma_ror_result),
      .dma_ror_result_key(dma_ror_result_key),
      .ror_dma_release_valid(ror_dma_release_valid),
      .dma_ror_release_ready(dma_ror_release_ready),
      .ror_dma_release(ror_dma_release),
      .mac_mem_aw_valid(mac_mem_aw_valid),
      .mac_mem_aw(mac_mem_aw),
      .mem_mac_aw_ready(mem_mac_aw_ready),
      .mac_mem_w_valid(mac_mem_w_valid),
      .mac_mem_w(mac_mem_w),
      .mem_mac_w_ready(mem_mac_w_ready),
      .mem_mac_b_valid(mem_mac_b_valid),
      .mem_mac_b(mem_mac_b),
      .mac_mem_b_ready(mac_mem_b_ready),
      .mac_mem_ar_valid(mac_mem_ar_valid),
      .mac_mem_ar(mac_mem_ar),
      .mem_mac_ar_ready(mem_mac_ar_ready),
      .mem_mac_r_valid(mem_mac_r_valid),
      .mem_mac_r(mem_mac_r),
      .mac_mem_r_ready(mac_mem_r_ready)
  );

  // -----------------------------------------------------------------------
  // Host memory model
  // -----------------------------------------------------------------------

  logic [7:0] mem[longint unsigned];

  int unsigned lat_min = 4;
  int unsigned lat_max = 60;
  int unsigned ar_ready_pct = 80;
  int unsigned aw_ready_pct = 80;
  int unsigned w_ready_pct = 80;
  int unsigned r_busy_pct = 20;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     id;
    axi_resp_e       resp;
    longint unsigned due;
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } wbeat_t;

  burst_t      read_q        [3] [$];
  int unsigned read_beat     [3];
  burst_t      aw_q          [$];
  wbeat_t      w_q           [$];
  int unsigned w_beat;
  burst_t      b_q           [3] [$];
  int unsigned reads_out;
  int unsigned reads_out_max;
  int unsigned ar_count;
  int unsigned aw_count;

  // Unwritten memory reads a fixed pattern of its address
  function automatic logic [7:0] mem_byte(input longint unsigned addr);
    if (mem.exists(addr)) begin
      return mem[addr];
    end
    return addr[7:0] ^ addr[15:8] ^ addr[23:16] ^ 8'h5A;
  endfunction

  // One extra failing slot, outside the error regions
  longint unsigned fail_slot_addr = '1;

  function automatic axi_resp_e region_resp(input longint unsigned addr);
    if (addr == fail_slot_addr) begin
      return AXI_RESP_SLVERR;
    end
    if (addr >= SLVERR_BASE && addr < SLVERR_BASE + ERR_SIZE) begin
      return AXI_RESP_SLVERR;
    end
    if (addr >= DECERR_BASE && addr < DECERR_BASE + ERR_SIZE) begin
      return AXI_RESP_DECERR;
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic int unsigned draw_latency();
    return lat_min + ($urandom % (lat_max - lat_min + 1));
  endfunction

  // Check the burst rules on every address
  function automatic void check_burst(input axi_ax_t ax, input string kind);
    int unsigned bytes;
    bytes = (32'(ax.len) + 1) * 16;
    check(bytes <= 256, $sformatf("%s burst of %0d octets", kind, bytes));
    check((ax.addr[11:0] + bytes) <= 4096, $sformatf("%s burst at %h crosses 4 KB", kind, ax.addr));
    check(ax.size == 3'd4 && ax.burst == 2'd1, $sformatf("%s size or burst type", kind));
  endfunction

  int pick[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // Drop every transaction in flight, as the interconnect does on reset
      for (int i = 0; i < 3; i++) begin
        read_q[i].delete();
        b_q[i].delete();
        read_beat[i] = 0;
      end
      aw_q.delete();
      w_q.delete();
      w_beat = 0;
      reads_out = 0;
      mem_mac_ar_ready <= 1'b0;
      mem_mac_aw_ready <= 1'b0;
      mem_mac_w_ready <= 1'b0;
      mem_mac_r_valid <= 1'b0;
      mem_mac_r <= '0;
      mem_mac_b_valid <= 1'b0;
      mem_mac_b <= '0;
    end else begin
      // Read addresses
      if (mac_mem_ar_valid && mem_mac_ar_ready) begin
        burst_t b;
        check_burst(mac_mem_ar, "read");
        b.addr = mac_mem_ar.addr;
        b.len  = mac_mem_ar.len;
        b.id   = mac_mem_ar.id;
        b.resp = region_resp(mac_mem_ar.addr);
        b.due  = cycle + draw_latency();
        check(b.id < 3, "read ID out of range");
        if (b.id < 3) begin
          read_q[b.id].push_back(b);
        end
        reads_out++;
        ar_count++;
        if (reads_out > reads_out_max) reads_out_max = reads_out;
        check(reads_out <= READS_MAX, $sformatf("%0d reads outstanding", reads_out));
      end

      // Read data taken in this cycle
      if (mem_mac_r_valid) begin
        int unsigned id;
        id = mem_mac_r.id;
        check(mac_mem_r_ready, "RVALID without RREADY");
        read_beat[id]++;
        if (mem_mac_r.last) begin
          void'(read_q[id].pop_front());
          read_beat[id] = 0;
          reads_out--;
        end
      end

      // Next read beat from any ID whose head is due, interleaved by ID
      mem_mac_r_valid <= 1'b0;
      pick.delete();
      for (int i = 0; i < 3; i++) begin
        if (read_q[i].size() != 0 && read_q[i][0].due <= cycle) begin
          pick.push_back(i);
        end
      end
      if (pick.size() != 0 && ($urandom % 100) >= r_busy_pct) begin
        int unsigned id;
        int unsigned beat;
        burst_t b;
        axi_r_t r;
        id = pick[$urandom%pick.size()];
        b = read_q[id][0];
        beat = read_beat[id];
        if (beat <= b.len) begin
          r.id   = 4'(id);
          r.resp = b.resp;
          r.last = (beat == b.len);
          for (int k = 0; k < 16; k++) begin
            r.data[8*k+:8] = mem_byte({b.addr[39:4], 4'd0} + 16 * beat + k);
          end
          mem_mac_r <= r;
          mem_mac_r_valid <= 1'b1;
        end
      end

      // Write addresses and data
      if (mac_mem_aw_valid && mem_mac_aw_ready) begin
        burst_t b;
        check_burst(mac_mem_aw, "write");
        b.addr = mac_mem_aw.addr;
        b.len  = mac_mem_aw.len;
        b.id   = mac_mem_aw.id;
        b.resp = region_resp(mac_mem_aw.addr);
        aw_q.push_back(b);
        aw_count++;
      end
      if (mac_mem_w_valid && mem_mac_w_ready) begin
        wbeat_t w;
        w.data = mac_mem_w.data;
        w.strb = mac_mem_w.strb;
        w.last = mac_mem_w.last;
        w_q.push_back(w);
      end
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        burst_t b;
        wbeat_t w;
        b = aw_q[0];
        w = w_q.pop_front();
        if (b.resp == AXI_RESP_OKAY) begin
          for (int k = 0; k < 16; k++) begin
            if (w.strb[k]) begin
              mem[b.addr+16*w_beat+k] = w.data[8*k+:8];
            end
          end
        end
        check(w.last == (w_beat == b.len), "WLAST does not match the burst length");
        if (w_beat == b.len) begin
          b.due = cycle + draw_latency();
          b_q[b.id].push_back(b);
          void'(aw_q.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      // Write responses in order per ID
      if (mem_mac_b_valid) begin
        check(mac_mem_b_ready, "BVALID without BREADY");
        void'(b_q[mem_mac_b.id].pop_front());
      end
      mem_mac_b_valid <= 1'b0;
      pick.delete();
      for (int i = 0; i < 3; i++) begin
        if (b_q[i].size() != 0 && b_q[i][0].due <= cycle) begin
          pick.push_back(i);
        end
      end
      if (pick.size() != 0) begin
        int unsigned id;
        id = pick[$urandom%pick.size()];
        mem_mac_b.id <= 4'(id);
        mem_mac_b.resp <= b_q[id][0].resp;
        mem_mac_b_valid <= 1'b1;
      end

      mem_mac_ar_ready <= (($urandom % 100) < ar_ready_pct);
      mem_mac_aw_ready <= (($urandom % 100) < aw_ready_pct);
      mem_mac_w_ready  <= (($urandom % 100) < w_ready_pct);
    end
  end

  task automatic mem_write(input longint unsigned addr, input logic [7:0] bytes[]);
    foreach (bytes[k]) begin
      mem[addr+k] = bytes[k];
    end
  endtask

  function automatic logic [127:0] mem_word(input longint unsigned addr);
    logic [127:0] w;
    for (int k = 0; k < 16; k++) begin
      w[8*k+:8] = mem_byte(addr + k);
    end
    return w;
  endfunction

  // -----------------------------------------------------------------------
  // Monitors
  // -----------------------------------------------------------------------

  desc_rsp_t                     desc_seen           [       $];
  data_rsp_t                     data_seen           [       $];
  queue_event_t                  qevent_seen         [       $];
  ror_result_t                   ror_seen            [       $];
  int unsigned                   event_count         [DMA_EV_W];
  int unsigned                   rx_write_err_pulses = 0;
  int unsigned                   desc_err_pulses = 0;
  logic         [    RING_W-1:0] err_ring_seen;
  int unsigned                   data_ready_pct = 70;
  int unsigned                   desc_ready_pct = 80;
  logic         [TBL_DATA_W-1:0] tbl_rd_seen         [       $];

  always @(posedge clk) begin
    if (rst_n) begin
      if (dma_agg_desc_valid && agg_dma_desc_ready) desc_seen.push_back(dma_agg_desc);
      if (dma_agg_data_valid && agg_dma_data_ready) data_seen.push_back(dma_agg_data);
      if (dma_ca_qevent_valid) qevent_seen.push_back(dma_ca_qevent);
      if (dma_ror_result_valid) ror_seen.push_back(dma_ror_result);
      if (dma_reg_tbl_rd_valid) tbl_rd_seen.push_back(dma_reg_tbl_rd_data);
      for (int i = 0; i < DMA_EV_W; i++) begin
        if (dma_reg_event[i]) event_count[i]++;
      end
      if (dma_reg_event[DMA_EV_DESC_ERR]) err_ring_seen = dma_reg_err_ring;
      if (dma_reg_err_event.rx_data_write_err) rx_write_err_pulses++;
      if (dma_reg_err_event.desc_read_err) desc_err_pulses++;
      agg_dma_data_ready <= (($urandom % 100) < data_ready_pct);
      agg_dma_desc_ready <= (($urandom % 100) < desc_ready_pct);
    end else begin
      agg_dma_data_ready <= 1'b0;
      agg_dma_desc_ready <= 1'b0;
    end
  end

  // Hold the counters' ready low at random, and check that no receive
  // completion is counted while it is low
  int unsigned cnt_ready_pct = 100;
  int unsigned cnt_held_cycles = 0;
  int unsigned mic_short_pulses = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dma_reg_cnt_rx_valid && !reg_dma_cnt_rx_ready) check(1'b0, "receive completion counted without room");
      if (u_dut.rx_cpl_valid && !reg_dma_cnt_rx_ready) cnt_held_cycles++;
      if (dma_reg_cnt_mic_short) mic_short_pulses++;
    end
    reg_dma_cnt_rx_ready <= (($urandom % 100) < cnt_ready_pct);
  end

  // Give the drain room for session results with gaps, and check that it
  // issues one only after room was shown
  always @(posedge clk) begin
    if (rst_n) begin
      if (dma_ror_result_valid && !ror_ready_q) check(1'b0, "reorder result issued without room");
      ror_ready_q <= ror_dma_result_ready;
      ror_dma_result_ready <= (($urandom % 100) < 60);
    end else begin
      ror_ready_q <= 1'b0;
      ror_dma_result_ready <= 1'b0;
    end
  end

  // -----------------------------------------------------------------------
  // Drivers
  // -----------------------------------------------------------------------

  task automatic tick(input int unsigned n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic table_write(input table_e table_id, input int unsigned index,
                             input logic [127:0] data);
    @(negedge clk);
    reg_dma_tbl_wr_valid = 1'b1;
    reg_dma_tbl_wr.table_id = table_id;
    reg_dma_tbl_wr.index = TBL_INDEX_W'(index);
    reg_dma_tbl_wr.data = data;
    do @(posedge clk); while (!dma_reg_tbl_wr_ready);
    reg_dma_tbl_wr_valid <= 1'b0;
  endtask

  task automatic ring_setup(input int unsigned ring, input logic [39:0] base,
                            input int unsigned size_exp);
    ring_entry_t e;
    e = '0;
    e.valid = 1'b1;
    e.base = base;
    e.size_exp = 4'(size_exp);
    table_write(TBL_RING, ring, 128'(e));
  endtask

  task automatic doorbell(input int unsigned ring, input int unsigned index);
    @(negedge clk);
    reg_dma_doorbell_valid = 1'b1;
    reg_dma_doorbell_ring  = RING_W'(ring);
    reg_dma_doorbell_index = RING_INDEX_W'(index);
    tick();
    reg_dma_doorbell_valid <= 1'b0;
  endtask

  task automatic table_read(input int unsigned ring, output dma_ring_rd_t state);
    int unsigned prior;
    prior = tbl_rd_seen.size();
    @(negedge clk);
    reg_dma_tbl_rd_valid = 1'b1;
    reg_dma_tbl_rd_index = TBL_INDEX_W'(ring);
    do @(posedge clk); while (!dma_reg_tbl_rd_ready);
    reg_dma_tbl_rd_valid <= 1'b0;
    while (tbl_rd_seen.size() <= prior) tick();
    state = dma_ring_rd_t'(tbl_rd_seen[prior]);
  endtask

  task automatic desc_request(input int unsigned ring, input int unsigned index,
                              input int unsigned count, input bit refetch,
                              input bit planned = 1'b0);
    @(negedge clk);
    agg_dma_desc_req_valid = 1'b1;
    agg_dma_desc_req.txq.is_session = (ring >= AC_NUM);
    agg_dma_desc_req.txq.session = SESS_W'((ring >= AC_NUM) ? ring - AC_NUM : ring);
    agg_dma_desc_req.index = 16'(index);
    agg_dma_desc_req.count = 4'(count);
    agg_dma_desc_req.refetch = refetch;
    agg_dma_desc_req.planned = planned;
    do @(posedge clk); while (!dma_agg_desc_req_ready);
    agg_dma_desc_req_valid <= 1'b0;
  endtask

  task automatic wait_count(ref desc_rsp_t q[$], input int unsigned n, input string what);
    int unsigned guard;
    guard = 0;
    while (q.size() < n && guard < 20000) begin
      tick();
      guard++;
    end
    check(q.size() >= n, $sformatf("%s: %0d of %0d descriptors", what, q.size(), n));
  endtask

  // Compare descriptors against host memory, slot = index mod ring size
  task automatic expect_descs(input int unsigned ring, input logic [39:0] base,
                              input int unsigned size_exp, input int unsigned index,
                              input int unsigned count, input string what);
    wait_count(desc_seen, count, what);
    for (int unsigned i = 0; i < count && desc_seen.size() != 0; i++) begin
      desc_rsp_t d;
      longint unsigned addr;
      logic [255:0] want;
      d = desc_seen.pop_front();
      addr = base + 32 * ((index + i) % (1 << size_exp));
      want = {mem_word(addr + 16), mem_word(addr)};
      check(d.index == 16'(index + i), $sformatf(
            "%s: index %0d, expected %0d", what, d.index, index + i));
      check(d.desc == tx_desc_t'(want), $sformatf(
            "%s: descriptor %0d differs from memory", what, index + i));
      check(!d.error, $sformatf("%s: unexpected error on %0d", what, index + i));
      check(d.last == (i == count - 1), $sformatf("%s: last flag on %0d", what, i));
      check(d.txq.is_session == (ring >= AC_NUM), $sformatf("%s: queue kind", what));
    end
  endtask

  task automatic expect_empty(input string what);
    desc_rsp_t d;
    wait_count(desc_seen, 1, what);
    d = desc_seen.pop_front();
    check(d.error && d.empty && d.last, $sformatf("%s: expected one empty beat", what));
  endtask

  task automatic fill_descs(input logic [39:0] base, input int unsigned first,
                            input int unsigned count, input int unsigned size_exp);
    logic [7:0] bytes[];
    bytes = new[32];
    for (int unsigned i = first; i < first + count; i++) begin
      foreach (bytes[k]) bytes[k] = 8'($urandom);
      mem_write(base + 32 * (i % (1 << size_exp)), bytes);
    end
  endtask

  task automatic expect_qevent(input int unsigned ring, input bit has_work, input string what);
    int unsigned  guard;
    queue_event_t e;
    guard = 0;
    while (qevent_seen.size() == 0 && guard < 100) begin
      tick();
      guard++;
    end
    check(qevent_seen.size() != 0, $sformatf("%s: no queue event", what));
    if (qevent_seen.size() != 0) begin
      e = qevent_seen.pop_front();
      check(
          e.txq.is_session == (ring >= AC_NUM)
            && e.txq.session == SESS_W'((ring >= AC_NUM) ? ring - AC_NUM : ring)
            && e.has_work == has_work,
          $sformatf("%s: queue event %p", what, e));
    end
  endtask

  // -----------------------------------------------------------------------
  // Transmit data requests with a reference built from host memory
  // -----------------------------------------------------------------------

  data_req_t data_sent[$];

  task automatic data_request(input logic [39:0] addr, input int unsigned len,
                              input int unsigned tag);
    data_req_t r;
    r.addr = addr;
    r.len  = 16'(len);
    r.tag  = DATA_TAG_W'(tag);
    @(negedge clk);
    agg_dma_data_req_valid = 1'b1;
    agg_dma_data_req = r;
    do @(posedge clk); while (!dma_agg_data_req_ready);
    agg_dma_data_req_valid <= 1'b0;
    data_sent.push_back(r);
  endtask

  function automatic bit range_fails(input longint unsigned addr, input int unsigned len);
    longint unsigned first;
    longint unsigned last;
    first = {addr[39:4], 4'd0};
    last  = addr + len - 1;
    for (longint unsigned a = first; a <= last; a += 16) begin
      if (region_resp(a) != AXI_RESP_OKAY) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_data(input string what);
    int unsigned guard;
    guard = 0;
    while (data_sent.size() == 0 && guard < 1000) begin
      tick();
      guard++;
    end
    while (data_sent.size() != 0 && guard < 200000) begin
      data_req_t r;
      int unsigned got;
      bit failed;
      r = data_sent.pop_front();
      got = 0;
      failed = 1'b0;
      forever begin
        data_rsp_t w;
        while (data_seen.size() == 0 && guard < 200000) begin
          tick();
          guard++;
        end
        if (data_seen.size() == 0) break;
        w = data_seen.pop_front();
        check(w.tag == r.tag, $sformatf("%s: tag %0d, expected %0d", what, w.tag, r.tag));
        if (!range_fails(r.addr, r.len)) begin
          for (int k = 0; k < w.bytes; k++) begin
            check(w.data[8*k+:8] == mem_byte(r.addr + got + k), $sformatf(
                  "%s: octet %0d of %h+%0d", what, got + k, r.addr, r.len));
          end
        end
        got += w.bytes;
        failed = w.error;
        if (w.last) break;
      end
      check(got == r.len, $sformatf("%s: %0d octets for a request of %0d", what, got, r.len));
      check(failed == range_fails(r.addr, r.len), $sformatf(
            "%s: error flag %0d at %h", what, failed, r.addr));
    end
    check(data_seen.size() == 0, $sformatf("%s: %0d extra words", what, data_seen.size()));
  endtask

  // -----------------------------------------------------------------------
  // Receive staging and buffer ring
  // -----------------------------------------------------------------------

  typedef struct {
    logic [39:0] addr;
    int unsigned index;
  } rxbuf_t;

  typedef struct {
    rx_stage_hdr_t  hdr;
    rx_stage_info_t info;
    logic [7:0]     data[];
    bit             ecc;
    bit             hdr_ecc;
  } stage_entry_t;

  rxbuf_t      buffers   [$];
  int unsigned rx_posted;

  task automatic post_buffers(input int unsigned count, input int unsigned error_slot);
    logic [7:0] bytes[];
    bytes = new[16];
    for (int unsigned i = 0; i < count; i++) begin
      rxbuf_t b;
      rx_buf_entry_t e;
      b.addr = (rx_posted == error_slot) ? SLVERR_BASE + 40'h10_0000 : RX_DATA_BASE + RX_BUF_STRIDE * rx_posted + 40'(16 * ((rx_posted * 37) % 256));
      b.index = 1000 + rx_posted;
      e = '0;
      e.addr_low = b.addr[31:0];
      e.addr_high = 32'(b.addr[39:32]);
      e.buf_index = 16'(b.index);
      foreach (bytes[k]) bytes[k] = e[8*k+:8];
      mem_write(RX_BUF_BASE + 16 * (rx_posted % 32), bytes);
      buffers.push_back(b);
      rx_posted++;
    end
    doorbell(RING_RX_BUF, rx_posted);
  endtask

  task automatic stage_send(input stage_entry_t e);
    int unsigned words;
    words = (e.hdr.skip || e.hdr_ecc) ? 0 : (e.data.size() + 7) / 8;
    @(negedge clk);
    stg_dma_rx_valid = 1'b1;
    stg_dma_rx_data  = 64'(e.hdr);
    stg_dma_rx_info  = e.info;
    stg_dma_rx_last  = (words == 0);
    stg_dma_rx_error = e.hdr_ecc;
    do @(posedge clk); while (!dma_stg_rx_ready);
    for (int unsigned w = 0; w < words; w++) begin
      logic [63:0] d;
      d = '0;
      for (int k = 0; k < 8; k++) begin
        if (8 * w + k < e.data.size()) d[8*k+:8] = e.data[8*w+k];
      end
      stg_dma_rx_valid <= 1'b0;
      if (($urandom % 4) == 0) tick();
      @(negedge clk);
      stg_dma_rx_valid = 1'b1;
      stg_dma_rx_data  = d;
      stg_dma_rx_info  = '0;
      stg_dma_rx_last  = (w == words - 1);
      stg_dma_rx_error = e.ecc && (w == words / 2);
      do @(posedge clk); while (!dma_stg_rx_ready);
    end
    stg_dma_rx_valid <= 1'b0;
    stg_dma_rx_last  <= 1'b0;
    stg_dma_rx_error <= 1'b0;
  endtask

  function automatic stage_entry_t make_entry(input int unsigned length, input bit skip,
                                              input bit session, input int unsigned sn);
    stage_entry_t e;
    e.hdr = '0;
    e.hdr.length = MPDU_LEN_W'(length);
    e.hdr.skip = skip;
    e.hdr.in_session = session;
    e.hdr.session = SESS_W'(session ? 7 : 0);
    e.hdr.station = STA_W'(3);
    e.hdr.tid = 4'(session ? 5 : 0);
    e.hdr.sn = SN_W'(sn);
    e.hdr.rssi = -8'sd40;
    // Frames of this bench are unprotected, the receive engine is not here
    e.info = '0;
    e.info.rate = phy_rate_t'($urandom);
    e.info.tsf_low = $urandom;
    e.data = new[length];
    foreach (e.data[k]) e.data[k] = 8'($urandom);
    e.ecc = 1'b0;
    e.hdr_ecc = 1'b0;
    return e;
  endfunction

  // Read one 16-octet completion slot
  function automatic logic [127:0] ring_slot(input logic [39:0] base, input int unsigned slot);
    return mem_word(base + 16 * slot);
  endfunction

  // Wait for the completion at position n of a ring pass, by its phase bit
  task automatic wait_cpl(input logic [39:0] base, input int unsigned size_exp,
                          input int unsigned n, input int unsigned phase_bit,
                          output logic [127:0] word);
    int unsigned guard;
    bit phase;
    phase = ((n >> size_exp) % 2) == 0;
    guard = 0;
    word  = ring_slot(base, n % (1 << size_exp));
    while (word[phase_bit] != phase && guard < 20000) begin
      tick();
      guard++;
      word = ring_slot(base, n % (1 << size_exp));
    end
    check(word[phase_bit] == phase, $sformatf("completion %0d at %h not written", n, base));
  endtask

  // -----------------------------------------------------------------------
  // Test phases
  // -----------------------------------------------------------------------

  task automatic idle_inputs();
    reg_all_cfg <= '0;
    reg_all_cfg.rx_buf_size <= 16'(RX_BUF_SIZE);
    reg_dma_tbl_wr_valid <= 1'b0;
    reg_dma_tbl_wr <= '0;
    reg_dma_tbl_rd_valid <= 1'b0;
    reg_dma_tbl_rd_index <= '0;
    reg_dma_doorbell_valid <= 1'b0;
    reg_dma_doorbell_ring <= '0;
    reg_dma_doorbell_index <= '0;
    agg_dma_desc_req_valid <= 1'b0;
    agg_dma_desc_req <= '0;
    agg_dma_data_req_valid <= 1'b0;
    agg_dma_data_req <= '0;
    tba_dma_cpl_valid <= 1'b0;
    tba_dma_cpl <= '0;
    dag_dma_buf_take <= 1'b0;
    dag_dma_buf_return <= 1'b0;
    stg_dma_rx_valid <= 1'b0;
    stg_dma_rx_data <= '0;
    stg_dma_rx_last <= 1'b0;
    stg_dma_rx_error <= 1'b0;
    ror_dma_release_valid <= 1'b0;
    ror_dma_release <= '0;
  endtask

  task automatic setup_rings();
    tx_sess_entry_t s;
    logic [7:0] zeros[];
    zeros = new[16 * 32];
    foreach (zeros[k]) zeros[k] = 8'd0;
    mem_write(TX_CPL_BASE, zeros);
    mem_write(RX_CPL_BASE, zeros);
    ring_setup(1, RING_BE_BASE, 6);
    ring_setup(2, RING_VI_BASE, 4);
    ring_setup(3, RING_VO_BASE, 4);
    ring_setup(4, RING_S0_BASE, 4);
    ring_setup(RING_TX_CPL, TX_CPL_BASE, 4);
    ring_setup(RING_RX_BUF, RX_BUF_BASE, 5);
    ring_setup(RING_RX_CPL, RX_CPL_BASE, 5);
    s = '0;
    s.valid = 1'b1;
    s.station = STA_W'(5);
    s.tid = 4'd6;
    table_write(TBL_TX_SESS, 0, 128'(s));
  endtask

  task automatic test_descriptors();
    dma_ring_rd_t state;
    $display("phase: descriptor fetch from category and session rings");
    fill_descs(RING_BE_BASE, 0, 64, 6);
    fill_descs(RING_S0_BASE, 0, 16, 4);
    fill_descs(RING_VO_BASE, 0, 16, 4);

    doorbell(1, 20);
    expect_qevent(1, 1'b1, "ring 1 doorbell");
    desc_request(1, 0, 8, 1'b0);
    expect_descs(1, RING_BE_BASE, 6, 0, 8, "ring 1 first burst");

    $display("phase: category ring fetches ahead of the consumer index");
    desc_request(1, 0, 8, 1'b0);
    expect_descs(1, RING_BE_BASE, 6, 8, 8, "ring 1 new fetch before a completion");
    desc_request(1, 3, 5, 1'b1);
    expect_descs(1, RING_BE_BASE, 6, 3, 5, "ring 1 refetch before a completion");
    desc_request(1, 3, 5, 1'b1, 1'b1);
    expect_descs(1, RING_BE_BASE, 6, 3, 5, "ring 1 re-read of a planned MPDU before a completion");
    desc_request(1, 0, 8, 1'b1);
    expect_descs(1, RING_BE_BASE, 6, 0, 8, "ring 1 refetch at the consumer index");

    $display("phase: session ring with wrap");
    doorbell(4, 12);
    expect_qevent(4, 1'b1, "session 0 doorbell");
    desc_request(4, 0, 8, 1'b0);
    desc_request(4, 0, 8, 1'b0);
    expect_descs(4, RING_S0_BASE, 4, 0, 8, "session 0 first burst");
    expect_descs(4, RING_S0_BASE, 4, 8, 4, "session 0 clipped");
    expect_qevent(4, 1'b0, "session 0 drained");
    fill_descs(RING_S0_BASE, 12, 8, 4);
    doorbell(4, 20);
    expect_qevent(4, 1'b1, "session 0 second doorbell");
    desc_request(4, 0, 8, 1'b0);
    expect_descs(4, RING_S0_BASE, 4, 12, 8, "session 0 wrapped burst");
    expect_qevent(4, 1'b0, "session 0 drained again");
    desc_request(4, 14, 4, 1'b1);
    expect_descs(4, RING_S0_BASE, 4, 14, 4, "session 0 wrapped refetch");

    table_read(1, state);
    check(
        state.ring.valid && state.ring.base == RING_BE_BASE && state.host_index == 16'd20 && !state.halted,
        $sformatf("ring 1 table read %p", state));
  endtask

  task automatic test_descriptor_error();
    dma_ring_rd_t state;
    $display("phase: SLVERR on a descriptor read fails its slots and the ring goes on");
    doorbell(2, 4);
    expect_qevent(2, 1'b1, "ring 2 doorbell");
    doorbell(3, 4);
    expect_qevent(3, 1'b1, "ring 3 doorbell");
    desc_request(2, 0, 4, 1'b0);
    desc_request(3, 0, 4, 1'b0);
    wait_count(desc_seen, 4, "ring 2 failing burst");
    for (int i = 0; i < 4 && desc_seen.size() != 0; i++) begin
      desc_rsp_t d;
      d = desc_seen.pop_front();
      check(d.error, "ring 2 descriptor without error");
      check(!d.empty, "ring 2 failed descriptor marked empty");
      check(d.index == 16'(i), "ring 2 failed descriptor index");
      check(d.last == (i == 3), "ring 2 last flag");
    end
    expect_descs(3, RING_VO_BASE, 4, 0, 4, "ring 3 beside the failing ring");
    tick(20);
    check(event_count[DMA_EV_DESC_ERR] == 1, $sformatf(
          "%0d descriptor error events", event_count[DMA_EV_DESC_ERR]));
    check(err_ring_seen == RING_W'(2), "error ring number");
    desc_request(2, 0, 4, 1'b0);
    expect_empty("ring 2 new fetch before a completion");
    table_read(2, state);
    check(!state.halted && state.ring.valid && state.hw_index == 16'd0,
          $sformatf("ring 2 table read after the error %p", state));
    table_read(3, state);
    check(!state.halted, "ring 3 halted");
    qevent_seen.delete();
  endtask

  task automatic test_data(input int unsigned count, input string what);
    $display("phase: %s", what);
    fork
      begin
        for (int unsigned i = 0; i < count; i++) begin
          logic [39:0] addr;
          int unsigned len;
          addr = DATA_BASE + 40'($urandom % 'h10000);
          len  = 1 + ($urandom % 1600);
          if (i % 7 == 3) len = 1 + ($urandom % 40);
          if (i == count / 3) addr = SLVERR_BASE + 40'h200 + 40'($urandom % 64);
          if (i == count / 2) addr = DECERR_BASE - 40'd100;
          data_request(addr, len, i % 16);
          if (($urandom % 3) == 0) tick($urandom % 20);
        end
      end
      check_data(what);
    join
  endtask

  task automatic test_tx_completions();
    logic [127:0] word;
    dma_ring_rd_t state;
    tx_cpl_req_t sent[$];
    int unsigned index;
    $display("phase: transmit completions with phase bits and a full ring");
    index = 0;
    fork
      for (int unsigned i = 0; i < 20; i++) begin
        tx_cpl_req_t c;
        c = '0;
        c.txq.session = 8'd1;
        c.desc_index = 16'(index);
        c.msdus = 6'((i % 3 == 0) ? 2 : 1);
        c.cpl.cookie = $urandom;
        c.cpl.sn = SN_W'(i);
        c.cpl.status = (i == 5) ? TXS_RETRY_LIMIT : TXS_OK;
        c.cpl.retries = 4'(i % 4);
        c.cpl.tsf_low = 32'(1000 + i);
        index += c.msdus;
        sent.push_back(c);
        @(negedge clk);
        tba_dma_cpl_valid = 1'b1;
        tba_dma_cpl = with_epoch(c);
        do @(posedge clk); while (!dma_tba_cpl_ready);
        tba_dma_cpl_valid <= 1'b0;
      end
      begin
        for (int unsigned n = 0; n < 20; n++) begin
          tx_cpl_t got;
          tx_cpl_t want;
          if (n == 16) begin
            tick(50);
            check(ring_slot(TX_CPL_BASE, 0) [63] == 1'b1, "completion ring overwritten while full");
            doorbell(RING_TX_CPL, 16);
          end
          wait_cpl(TX_CPL_BASE, 4, n, 63, word);
          got = tx_cpl_t'(word);
          want = sent[n].cpl;
          want.ring = 9'd1;
          want.msdus = 16'(sent[n].msdus);
          want.phase = (n < 16);
          check(got == want, $sformatf("transmit completion %0d: %p", n, got));
        end
      end
    join
    tick(100);
    table_read(1, state);
    check(state.hw_index == 16'(index), $sformatf(
          "ring 1 consumer %0d, expected %0d", state.hw_index, index));
    table_read(RING_TX_CPL, state);
    check(state.hw_index == 16'd20, $sformatf("completion producer %0d", state.hw_index));
    check(event_count[DMA_EV_TX_CPL] == 20, $sformatf(
          "%0d completion events", event_count[DMA_EV_TX_CPL]));

    $display("phase: completion write answered SLVERR");
    ring_setup(RING_TX_CPL, SLVERR_BASE + 40'h20_0000, 4);
    begin
      tx_cpl_req_t c;
      c = '0;
      c.txq.session = 8'd1;
      c.desc_index = 16'(index);
      c.msdus = 6'd3;
      @(negedge clk);
      tba_dma_cpl_valid = 1'b1;
      tba_dma_cpl = with_epoch(c);
      do @(posedge clk); while (!dma_tba_cpl_ready);
      tba_dma_cpl_valid <= 1'b0;
      index += 3;
    end
    tick(200);
    check(event_count[DMA_EV_CPL_WR_ERR] == 1, "no completion write error event");
    check(event_count[DMA_EV_TX_CPL] == 20, "failed completion counted as written");
    table_read(1, state);
    check(state.hw_index == 16'(index - 3), $sformatf(
          "ring 1 consumer %0d before the failed completion is written", state.hw_index));

    $display("phase: the failed completion ring halts until its entry is written again");
    table_read(RING_TX_CPL, state);
    check(state.halted, "completion ring not halted after a failed write");
    begin
      tx_cpl_req_t c;
      logic [127:0] word;
      logic [7:0] zeros[];
      tx_cpl_t written;
      bit taken;
      int unsigned guard;
      c = '0;
      c.txq.session = 8'd1;
      c.desc_index = 16'(index - 10);
      c.msdus = 6'd1;
      c.cpl.cookie = 32'hC0FF_EE01;
      taken = 1'b0;
      fork
        begin
          @(negedge clk);
          tba_dma_cpl_valid = 1'b1;
          tba_dma_cpl = with_epoch(c);
          do @(posedge clk); while (!dma_tba_cpl_ready);
          tba_dma_cpl_valid <= 1'b0;
          taken = 1'b1;
        end
        begin
          tick(300);
          check(!taken, "completion taken by a halted ring");
          zeros = new[16 * 16];
          foreach (zeros[k]) zeros[k] = 8'd0;
          mem_write(TX_CPL_BASE, zeros);
          ring_setup(RING_TX_CPL, TX_CPL_BASE, 4);
        end
      join
      wait_cpl(TX_CPL_BASE, 4, 0, 63, word);
      written = tx_cpl_t'(word);
      check(written.cookie == 32'd0, "failed completion not written first after the restart");
      wait_cpl(TX_CPL_BASE, 4, 1, 63, word);
      written = tx_cpl_t'(word);
      check(written.cookie == 32'hC0FF_EE01, "waiting completion not written after the restart");
      table_read(RING_TX_CPL, state);
      check(!state.halted && state.hw_index == 16'd2, "completion ring state after the restart");
      guard = 0;
      do begin
        table_read(1, state);
        guard++;
      end while (state.hw_index != 16'(index) && guard < 50);
      check(state.hw_index == 16'(index), $sformatf(
            "ring 1 consumer %0d after the failed completion is written", state.hw_index));
    end

    $display("phase: a late completion never moves the consumer index back");
    tick(200);
    table_read(1, state);
    check(state.hw_index == 16'(index), $sformatf("consumer moved back to %0d", state.hw_index));
    ring_setup(RING_TX_CPL, TX_CPL_BASE, 4);
  endtask

  // Watch the transmit completion writes around a failing response
  longint unsigned cpl_fail_cycle = 0;
  int unsigned     cpl_aw_after_fail = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (mem_mac_b_valid && mem_mac_b.id == AXI_ID_TX_CPL && mem_mac_b.resp != AXI_RESP_OKAY &&
          cpl_fail_cycle == 0) begin
        cpl_fail_cycle = cycle;
      end
      if (mac_mem_aw_valid && mem_mac_aw_ready && mac_mem_aw.id == AXI_ID_TX_CPL &&
          cpl_fail_cycle != 0 && cycle > cpl_fail_cycle) begin
        cpl_aw_after_fail++;
      end
    end
  end

  // A completion write fails while the writes behind it are in flight. No
  // address follows the failing response, and after the restart the failed
  // completion and every one behind it are written from slot 0 with phase 1.
  task automatic test_cpl_halt_inflight();
    localparam logic [39:0] HALT_CPL_BASE = TX_CPL_BASE + 40'h10_0000;
    localparam int unsigned FAIL_SLOT = 2;
    localparam int unsigned SENT = 6;
    logic [7:0] zeros[];
    logic [127:0] word;
    dma_ring_rd_t state;
    int unsigned index;
    int unsigned guard;
    $display("phase: completion write fails with the writes behind it in flight");
    zeros = new[16 * 16];
    foreach (zeros[k]) zeros[k] = 8'd0;
    mem_write(HALT_CPL_BASE, zeros);
    ring_setup(RING_TX_CPL, HALT_CPL_BASE, 4);
    fail_slot_addr = HALT_CPL_BASE + 16 * FAIL_SLOT;
    cpl_fail_cycle = 0;
    cpl_aw_after_fail = 0;
    lat_min = 30;
    lat_max = 30;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    table_read(1, state);
    index = state.hw_index;
    fork
      for (int unsigned i = 0; i < SENT; i++) begin
        tx_cpl_req_t c;
        c = '0;
        c.txq.session = 8'd1;
        c.desc_index = 16'(index + i);
        c.msdus = 6'd1;
        c.cpl.cookie = 32'hCA11_0000 + i;
        c.cpl.sn = SN_W'(300 + i);
        @(negedge clk);
        tba_dma_cpl_valid = 1'b1;
        tba_dma_cpl = with_epoch(c);
        do @(posedge clk); while (!dma_tba_cpl_ready);
        tba_dma_cpl_valid <= 1'b0;
      end
      begin
        guard = 0;
        while (cpl_fail_cycle == 0 && guard < 5000) begin
          tick();
          guard++;
        end
        tick(400);
        check(cpl_fail_cycle != 0, "no failing completion response seen");
        check(cpl_aw_after_fail == 0, $sformatf(
              "%0d completion addresses after the failing response", cpl_aw_after_fail));
        table_read(RING_TX_CPL, state);
        check(state.halted, "completion ring not halted after the failed write");
        for (int unsigned n = 0; n < FAIL_SLOT; n++) begin
          tx_cpl_t early;
          early = tx_cpl_t'(ring_slot(HALT_CPL_BASE, n));
          check(early.phase && early.cookie == 32'hCA11_0000 + n, $sformatf(
                "completion %0d before the failure", n));
        end

        // Restart with a cleared ring
        fail_slot_addr = '1;
        mem_write(HALT_CPL_BASE, zeros);
        ring_setup(RING_TX_CPL, HALT_CPL_BASE, 4);
      end
    join
    index += SENT;

    // Expect the failed completion first, then every one behind it in order
    for (int unsigned n = 0; n < SENT - FAIL_SLOT; n++) begin
      tx_cpl_t got;
      wait_cpl(HALT_CPL_BASE, 4, n, 63, word);
      got = tx_cpl_t'(word);
      check(got.cookie == 32'hCA11_0000 + FAIL_SLOT + n && got.phase, $sformatf(
            "completion in slot %0d after the restart: cookie %h", n, got.cookie));
    end
    tick(200);
    word = ring_slot(HALT_CPL_BASE, SENT - FAIL_SLOT);
    check(!word[63], "extra completion after the restart");
    table_read(RING_TX_CPL, state);
    check(!state.halted && state.hw_index == 16'(SENT - FAIL_SLOT), $sformatf(
          "completion ring after the restart: halted %0b producer %0d", state.halted,
          state.hw_index));
    guard = 0;
    do begin
      table_read(1, state);
      guard++;
    end while (state.hw_index != 16'(index) && guard < 50);
    check(state.hw_index == 16'(index), $sformatf(
          "ring 1 consumer %0d, expected %0d", state.hw_index, index));
    lat_min = 4;
    lat_max = 60;
    aw_ready_pct = 80;
    w_ready_pct = 80;
    mem_write(TX_CPL_BASE, zeros);
    ring_setup(RING_TX_CPL, TX_CPL_BASE, 4);
  endtask

  // Session ring 7 from SSN 4092: completions written out of ring order
  task automatic test_out_of_order();
    tx_sess_entry_t s;
    dma_ring_rd_t state;
    int unsigned msdus[10];
    int unsigned first[10];
    bit done[10];
    int unsigned order[10];
    int unsigned expected;
    int unsigned slot;
    $display("phase: session ring completions out of ring order");
    order = '{1, 2, 0, 4, 3, 6, 7, 5, 9, 8};
    s = '0;
    s.valid = 1'b1;
    s.station = STA_W'(5);
    s.tid = 4'd6;
    s.ssn = SN_W'(4092);
    table_write(TBL_TX_SESS, 3, 128'(s));
    ring_setup(7, RING_S0_BASE, 4);
    slot = 0;
    for (int i = 0; i < 10; i++) begin
      msdus[i] = 1 + (i * 7) % 3;
      first[i] = slot;
      slot += msdus[i];
      done[i] = 1'b0;
    end
    foreach (order[k]) begin
      tx_cpl_req_t c;
      int unsigned i;
      i = order[k];
      c = '0;
      c.txq.is_session = 1'b1;
      c.txq.session = SESS_W'(3);
      c.desc_index = 16'(first[i]);
      c.msdus = 6'(msdus[i]);
      c.cpl.sn = SN_W'(4092 + i);
      c.cpl.cookie = 32'(i);
      // The scoreboard window starts at the first SN not yet resolved
      expected = 0;
      while (expected < 10 && done[expected]) expected++;
      c.window_sn = SN_W'(4092 + expected);
      @(negedge clk);
      tba_dma_cpl_valid = 1'b1;
      tba_dma_cpl = with_epoch(c);
      do @(posedge clk); while (!dma_tba_cpl_ready);
      tba_dma_cpl_valid <= 1'b0;
      done[i] = 1'b1;

      // The consumer passes the MPDUs done in ring order from the first
      expected = 0;
      for (int j = 0; j < 10 && done[j]; j++) expected += msdus[j];
      // Give the completion write time for its response
      for (int w = 0; w < 40; w++) begin
        tick(50);
        table_read(7, state);
        if (state.hw_index == 16'(expected)) break;
      end
      tick(100);
      table_read(7, state);
      check(state.hw_index == 16'(expected), $sformatf(
            "after SN %0d the consumer is %0d, expected %0d", 4092 + i, state.hw_index, expected));
    end
    ring_setup(RING_TX_CPL, TX_CPL_BASE, 4);
  endtask

  // One session MPDU of a setup, completed through the side channel
  typedef struct {
    int unsigned sn;
    int unsigned first;
    int unsigned msdus;
    int unsigned gen;
    int unsigned window_sn;
  } rewrite_cpl_t;

  task automatic session_cpl(input int unsigned session, input rewrite_cpl_t m);
    tx_cpl_req_t c;
    c = '0;
    c.txq.is_session = 1'b1;
    c.txq.session = SESS_W'(session);
    c.desc_index = 16'(m.first);
    c.msdus = 6'(m.msdus);
    c.session_gen = SESS_GEN_W'(m.gen);
    c.window_sn = SN_W'(m.window_sn);
    c.cpl.sn = SN_W'(m.sn);
    c.cpl.cookie = 32'(m.sn);
    @(negedge clk);
    tba_dma_cpl_valid = 1'b1;
    tba_dma_cpl = c;
    do @(posedge clk); while (!dma_tba_cpl_ready);
    tba_dma_cpl_valid <= 1'b0;
  endtask

  // Wait for the consumer index to settle, then compare it
  task automatic expect_consumer(input int unsigned ring, input int unsigned expected,
                                 input string what);
    dma_ring_rd_t state;
    for (int w = 0; w < 40; w++) begin
      tick(50);
      table_read(ring, state);
      if (state.hw_index == 16'(expected)) break;
    end
    tick(100);
    table_read(ring, state);
    check(state.hw_index == 16'(expected), $sformatf(
          "%s: consumer %0d, expected %0d", what, state.hw_index, expected));
  endtask

  // Session 4 on ring 8 written again while completions of the earlier setup are still to come.
  // Six MPDUs of the earlier setup hold slots 0 to 7, and the descriptors behind them go to the
  // new setup. Each completion is checked for the consumer index it must leave.
  task automatic test_session_rewrite(input string label, input int unsigned old_ssn,
                                      input int unsigned new_ssn, input bit twice);
    localparam logic [39:0] REWRITE_BASE = 40'h00_1003_0000;
    localparam int unsigned REWRITE_SIZE_EXP = 5;
    localparam int unsigned OLD_MPDUS = 6;
    localparam int unsigned NEW_MPDUS = 3;
    tx_sess_entry_t s;
    int unsigned msdus[OLD_MPDUS + NEW_MPDUS];
    int unsigned first[OLD_MPDUS + NEW_MPDUS];
    bit done[OLD_MPDUS + NEW_MPDUS];
    int unsigned late_order[5];
    int unsigned new_order[NEW_MPDUS];
    int unsigned slot;
    int unsigned expected;
    int unsigned gen;
    int unsigned start_sn;
    rewrite_cpl_t m;
    $display("phase: session entry written again, %s", label);
    msdus = '{1, 2, 1, 1, 2, 1, 1, 2, 1};
    slot = 0;
    foreach (msdus[i]) begin
      first[i] = slot;
      slot += msdus[i];
      done[i] = 1'b0;
    end
    ring_setup(RING_TX_CPL, TX_CPL_BASE, 4);
    gen = 0;
    s = '0;
    s.valid = 1'b1;
    s.station = STA_W'(2);
    s.tid = 4'd1;
    s.win_size = 7'd16;
    s.ssn = SN_W'(old_ssn);
    table_write(TBL_TX_SESS, 4, 128'(s));
    ring_setup(8, REWRITE_BASE, REWRITE_SIZE_EXP);
    fill_descs(REWRITE_BASE, 0, slot, REWRITE_SIZE_EXP);
    doorbell(8, slot);
    desc_request(8, 0, 8, 1'b0);
    desc_request(8, 0, 8, 1'b0);
    expect_descs(8, REWRITE_BASE, REWRITE_SIZE_EXP, 0, 8, {label, ": first burst"});
    expect_descs(8, REWRITE_BASE, REWRITE_SIZE_EXP, 8, slot - 8, {label, ": second burst"});

    // Complete the first MPDU before the write
    m = '{sn: old_ssn, first: first[0], msdus: msdus[0], gen: gen, window_sn: old_ssn};
    session_cpl(4, m);
    done[0] = 1'b1;
    expect_consumer(8, first[1], {label, ": before the write"});

    // Write the entry, and with twice set write it once more with an empty setup between
    s.ssn = SN_W'(new_ssn);
    table_write(TBL_TX_SESS, 4, 128'(s));
    if (twice) begin
      s.ssn = SN_W'(new_ssn + 7);
      table_write(TBL_TX_SESS, 4, 128'(s));
      s.ssn = SN_W'(new_ssn);
      table_write(TBL_TX_SESS, 4, 128'(s));
    end

    // The earlier setup's MPDUs complete after the write, one acknowledged out of order
    late_order = '{2, 1, 3, 5, 4};
    foreach (late_order[k]) begin
      int unsigned i;
      i = late_order[k];
      start_sn = old_ssn + 1;
      m = '{sn: old_ssn + i, first: first[i], msdus: msdus[i], gen: gen, window_sn: start_sn};
      session_cpl(4, m);
      done[i] = 1'b1;
      expected = 0;
      for (int j = 0; j < OLD_MPDUS && done[j]; j++) expected += msdus[j];
      expect_consumer(8, expected, $sformatf("%s: earlier SN %0d after the write", label,
                                             old_ssn + i));
    end

    // The new setup's MPDUs complete out of order
    gen += twice ? 3 : 1;
    new_order = '{1, 0, 2};
    foreach (new_order[k]) begin
      int unsigned i;
      i = OLD_MPDUS + new_order[k];
      start_sn = new_ssn;
      while (start_sn < new_ssn + NEW_MPDUS && done[OLD_MPDUS + start_sn - new_ssn]) start_sn++;
      m = '{sn: new_ssn + new_order[k], first: first[i], msdus: msdus[i], gen: gen,
            window_sn: start_sn % 4096};
      m.sn = m.sn % 4096;
      session_cpl(4, m);
      done[i] = 1'b1;
      expected = 0;
      for (int j = 0; j < OLD_MPDUS + NEW_MPDUS && done[j]; j++) expected += msdus[j];
      expect_consumer(8, expected, $sformatf("%s: new SN %0d", label, m.sn));
    end
    check(expected == slot, $sformatf("%s: %0d of %0d slots returned", label, expected, slot));

    // Leave the ring and the queues as they were
    ring_setup(RING_TX_CPL, TX_CPL_BASE, 4);
    qevent_seen.delete();
  endtask

  // Three setups of session 4 back to back, the last two written before any completion. The
  // middle setup's two MPDUs complete as the third write drops them, in SN order.
  task automatic test_session_chain();
    localparam logic [39:0] CHAIN_BASE = 40'h00_1003_0000;
    localparam int unsigned CHAIN_SIZE_EXP = 5;
    localparam int unsigned CHAIN_MPDUS = 6;
    tx_sess_entry_t s;
    rewrite_cpl_t mpdu[CHAIN_MPDUS];
    int unsigned order[CHAIN_MPDUS];
    int unsigned ssn[3];
    bit done[CHAIN_MPDUS];
    int unsigned slot;
    int unsigned expected;
    $display("phase: session entry written twice before any completion");
    ssn = '{4090, 10, 40};
    slot = 0;
    for (int i = 0; i < CHAIN_MPDUS; i++) begin
      mpdu[i].sn = (ssn[i / 2] + i % 2) % 4096;
      mpdu[i].first = slot;
      mpdu[i].msdus = 1 + i % 2;
      mpdu[i].gen = 5 + i / 2;
      mpdu[i].window_sn = ssn[i / 2];
      slot += mpdu[i].msdus;
      done[i] = 1'b0;
    end
    ring_setup(RING_TX_CPL, TX_CPL_BASE, 4);
    s = '0;
    s.valid = 1'b1;
    s.station = STA_W'(2);
    s.tid = 4'd1;
    s.win_size = 7'd16;
    s.ssn = SN_W'(ssn[0]);
    table_write(TBL_TX_SESS, 4, 128'(s));
    ring_setup(8, CHAIN_BASE, CHAIN_SIZE_EXP);
    fill_descs(CHAIN_BASE, 0, slot, CHAIN_SIZE_EXP);
    doorbell(8, slot);
    desc_request(8, 0, 8, 1'b0);
    desc_request(8, 0, 8, 1'b0);
    expect_descs(8, CHAIN_BASE, CHAIN_SIZE_EXP, 0, 8, "chain: first burst");
    expect_descs(8, CHAIN_BASE, CHAIN_SIZE_EXP, 8, slot - 8, "chain: second burst");

    // Write the second and third setups, then complete in the order the scoreboard would
    s.ssn = SN_W'(ssn[1]);
    table_write(TBL_TX_SESS, 4, 128'(s));
    s.ssn = SN_W'(ssn[2]);
    table_write(TBL_TX_SESS, 4, 128'(s));
    order = '{1, 0, 2, 3, 5, 4};
    foreach (order[k]) begin
      session_cpl(4, mpdu[order[k]]);
      done[order[k]] = 1'b1;
      expected = 0;
      for (int j = 0; j < CHAIN_MPDUS && done[j]; j++) expected += mpdu[j].msdus;
      expect_consumer(8, expected, $sformatf("chain: SN %0d of setup %0d", mpdu[order[k]].sn,
                                             order[k] / 2));
    end
    check(expected == slot, $sformatf("chain: %0d of %0d slots returned", expected, slot));
    ring_setup(RING_TX_CPL, TX_CPL_BASE, 4);
    qevent_seen.delete();
  endtask

  task automatic test_receive();
    int unsigned taken;
    $display("phase: receive buffer ring counting");
    post_buffers(24, 5);
    tick(300);
    taken = 0;
    @(negedge clk);
    while (dma_dag_buf_avail && taken < 40) begin
      dag_dma_buf_take = 1'b1;
      @(negedge clk);
      taken++;
    end
    dag_dma_buf_take = 1'b0;
    tick();
    check(taken == 24, $sformatf("%0d buffers counted, expected 24", taken));
    check(!dma_dag_buf_avail, "buffer still available");
    @(negedge clk);
    dag_dma_buf_return = 1'b1;
    repeat (3) @(negedge clk);
    dag_dma_buf_return = 1'b0;
    tick();
    check(dma_dag_buf_avail, "returned buffers not counted");
    cnt_ready_pct = 40;
    rx_drain_run(0, 1, 1'b1);
    cnt_ready_pct = 100;
    check(cnt_held_cycles != 0, "receive completions never waited for the counters");
    $display("receive completions waited %0d cycles for the counters", cnt_held_cycles);
  endtask

  // Drain a fixed mix of entries and check buffers, results and completions
  task automatic rx_drain_run(input int unsigned cpl_first, input int unsigned write_errors,
                              input bit with_short = 1'b0);
    stage_entry_t entries[$];
    rx_cpl_t releases[$];
    int unsigned cpl_n;
    int unsigned ror_n;
    int unsigned errors_before;
    int unsigned written_before;
    int unsigned pulses_before;
    int unsigned short_before;
    int unsigned short_want;
    short_before   = mic_short_pulses;
    short_want     = 0;
    errors_before  = event_count[DMA_EV_RX_DATA_ERR];
    pulses_before  = rx_write_err_pulses;
    written_before = event_count[DMA_EV_RX_CPL];
    $display("phase: receive drain of committed and skipped entries");
    entries.push_back(make_entry(100, 1'b0, 1'b0, 10));
    entries.push_back(make_entry(60, 1'b1, 1'b0, 11));
    entries.push_back(make_entry(200, 1'b0, 1'b1, 100));
    entries.push_back(make_entry(1500, 1'b0, 1'b0, 12));
    entries.push_back(make_entry(3001, 1'b0, 1'b1, 101));
    entries.push_back(make_entry(5000, 1'b0, 1'b0, 13));
    entries.push_back(make_entry(333, 1'b0, 1'b0, 14));
    entries.push_back(make_entry(64, 1'b1, 1'b1, 102));
    entries.push_back(make_entry(77, 1'b0, 1'b0, 15));
    entries[8].ecc = 1'b1;
    entries.push_back(make_entry(17, 1'b0, 1'b1, 103));
    entries.push_back(make_entry(RX_BUF_SIZE, 1'b0, 1'b0, 16));
    entries.push_back(make_entry(16, 1'b0, 1'b1, 104));
    entries.push_back(make_entry(400, 1'b0, 1'b0, 17));
    entries[12].hdr_ecc = 1'b1;
    entries.push_back(make_entry(90, 1'b0, 1'b1, 105));
    entries[13].hdr_ecc = 1'b1;
    entries.push_back(make_entry(48, 1'b0, 1'b0, 18));
    // Protected MPDUs too short for the security header, one octet and the MIC
    if (with_short) begin
      for (int i = 0; i < 4; i++) begin
        stage_entry_t e;
        e = make_entry(26 + 4 * i, 1'b0, i == 1, i == 1 ? 106 : 19 + i);
        e.info.security.data_frame = 1'b1;
        e.info.security.decrypt = 1'b1;
        e.info.security.key_found = (i != 2);
        e.info.security.header_octets = 6'd26;
        entries.push_back(e);
      end
    end
    for (int i = 0; i < 3; i++) begin
      rx_cpl_t r;
      r = '0;
      r.in_session = 1'b1;
      r.sn = SN_W'(500 + i);
      r.buf_index = 16'(7000 + i);
      r.length = MPDU_LEN_W'(40 + i);
      releases.push_back(r);
    end
    fork
      foreach (entries[i]) stage_send(entries[i]);
      foreach (releases[i]) begin
        tick($urandom % 200);
        @(negedge clk);
        ror_dma_release_valid = 1'b1;
        ror_dma_release = releases[i];
        do @(posedge clk); while (!dma_ror_release_ready);
        ror_dma_release_valid <= 1'b0;
      end
    join
    tick(2000);

    // Check buffers, session results and the completion ring
    cpl_n = cpl_first;
    ror_n = 0;
    foreach (entries[i]) begin
      rxbuf_t b;
      rx_status_e status;
      if (entries[i].hdr.skip) continue;
      b = buffers.pop_front();
      status = RXS_OK;
      if (entries[i].data.size() > RX_BUF_SIZE) begin
        status = RXS_TOO_LONG;
      end else if (entries[i].info.security.decrypt && !entries[i].info.security.key_found) begin
        status = RXS_NO_KEY;
      end else if (entries[i].info.security.decrypt &&
                   (entries[i].data.size() <= int'(entries[i].info.security.header_octets) + 12)) begin
        status = RXS_MIC;
        short_want++;
      end else if (entries[i].hdr_ecc) begin
        status = RXS_ECC;
      end else if (region_resp(b.addr) != AXI_RESP_OKAY) begin
        status = RXS_WRITE_ERR;
      end else if (entries[i].ecc) begin
        status = RXS_ECC;
      end
      if ((status == RXS_OK || status == RXS_ECC) && !entries[i].hdr_ecc) begin
        for (int k = 0; k < entries[i].data.size(); k++) begin
          if (mem_byte(b.addr + k) != entries[i].data[k]) begin
            check(1'b0, $sformatf("entry %0d octet %0d in buffer %0d", i, k, b.index));
            break;
          end
        end
      end
      if (entries[i].hdr.in_session) begin
        ror_result_t r;
        check(ror_seen.size() != 0, $sformatf("entry %0d has no reorder result", i));
        if (ror_seen.size() != 0) begin
          r = ror_seen.pop_front();
          check(
              r.session == entries[i].hdr.session && r.sn == entries[i].hdr.sn
                && r.buf_index == 16'(b.index) && r.length == body_octets(entries[i].hdr.length) && r.status == status
                && r.station == entries[i].hdr.station && r.tid == entries[i].hdr.tid
                && r.rssi == entries[i].hdr.rssi && r.rate == entries[i].info.rate
                && r.tsf_low == entries[i].info.tsf_low,
              $sformatf("entry %0d reorder result %p", i, r));
        end
      end else begin
        logic [127:0] word;
        rx_cpl_t c;
        do begin
          wait_cpl(RX_CPL_BASE, 5, cpl_n, 39, word);
          c = rx_cpl_t'(word);
          cpl_n++;
          if (c.in_session) begin
            check(
                ror_n < releases.size() && c.buf_index == releases[ror_n].buf_index
                  && c.sn == releases[ror_n].sn,
                $sformatf("release %0d out of order", ror_n));
            ror_n++;
          end
        end while (c.in_session && cpl_n < 32);
        check(
            c.buf_index == 16'(b.index) && c.length == body_octets(entries[i].hdr.length) && c.status == status
              && c.sn == entries[i].hdr.sn && c.station == entries[i].hdr.station && c.rssi == entries[i].hdr.rssi
              && c.rate == entries[i].info.rate && c.tsf_low == entries[i].info.tsf_low,
            $sformatf("entry %0d completion %p", i, c));
      end
    end
    while (ror_n < releases.size() && cpl_n < 32) begin
      logic [127:0] word;
      rx_cpl_t c;
      wait_cpl(RX_CPL_BASE, 5, cpl_n, 39, word);
      c = rx_cpl_t'(word);
      cpl_n++;
      check(c.in_session && c.buf_index == releases[ror_n].buf_index, $sformatf("release %0d", ror_n
            ));
      ror_n++;
    end
    check(ror_seen.size() == 0, "extra reorder results");
    check(mic_short_pulses - short_before == short_want, $sformatf(
          "%0d short MIC failures counted, expected %0d", mic_short_pulses - short_before, short_want));
    check(rx_write_err_pulses - pulses_before == write_errors, $sformatf(
          "%0d receive write error pulses", rx_write_err_pulses - pulses_before));
    check(event_count[DMA_EV_RX_DATA_ERR] - errors_before == write_errors, $sformatf(
          "%0d receive write errors", event_count[DMA_EV_RX_DATA_ERR] - errors_before));
    check(event_count[DMA_EV_RX_CPL] - written_before == cpl_n - cpl_first, $sformatf(
          "%0d receive completion events for %0d",
          event_count[DMA_EV_RX_CPL] - written_before,
          cpl_n - cpl_first
          ));
  endtask

  task automatic test_reset();
    stage_entry_t big;
    $display("phase: reset with reads and a write burst in flight");
    lat_min = 200;
    lat_max = 400;
    post_buffers(4, 999);
    big = make_entry(3000, 1'b0, 1'b0, 20);
    fork
      begin
        for (int unsigned i = 0; i < 12; i++) begin
          data_request(DATA_BASE + 40'(i * 'h1000), 2000, i);
        end
        forever tick();
      end
      begin
        tick(60);
        stage_send(big);
        forever tick();
      end
      begin
        int unsigned guard;
        guard = 0;
        while (!(reads_out > 2 && aw_q.size() != 0 && w_q.size() == 0 && w_beat != 0) && guard < 5000) begin
          tick();
          guard++;
        end
        $display("reset at cycle %0d with %0d reads outstanding and a write burst at beat %0d",
                 cycle, reads_out, w_beat);
        check(reads_out > 2 && w_beat != 0, "reset did not land in mid-traffic");
      end
    join_any
    disable fork;
    rst_n <= 1'b0;
    idle_inputs();
    tick(3);
    data_sent.delete();
    data_seen.delete();
    desc_seen.delete();
    qevent_seen.delete();
    ror_seen.delete();
    buffers.delete();
    rx_posted = 0;
    lat_min   = 4;
    lat_max   = 60;
    tick(2);
    check(!mac_mem_ar_valid && !mac_mem_aw_valid && !mac_mem_w_valid, "AXI valid during reset");

    $display("phase: access in the first cycle after reset");
    rst_n <= 1'b1;
    reg_dma_tbl_wr_valid <= 1'b1;
    reg_dma_tbl_wr.table_id <= TBL_RING;
    reg_dma_tbl_wr.index <= TBL_INDEX_W'(3);
    reg_dma_tbl_wr.data <= 128'(ring_entry_t'{valid: 1'b1, base: RING_VO_BASE, size_exp: 4'd4});
    tick();
    check(!dma_reg_tbl_wr_ready, "table write taken in the first cycle after reset");
    tick();
    check(dma_reg_tbl_wr_ready, "table write not taken in the second cycle after reset");
    reg_dma_tbl_wr_valid <= 1'b0;
    doorbell(3, 6);
    expect_qevent(3, 1'b1, "ring 3 after reset");
    desc_request(3, 0, 8, 1'b0);
    expect_descs(3, RING_VO_BASE, 4, 0, 6, "ring 3 after reset");
    test_data(20, "transmit data after reset");
  endtask

  // Send completions for one ring and check them in the completion ring
  task automatic tx_cpl_run(input int unsigned ring, input int unsigned first_index,
                            input int unsigned count);
    tx_cpl_req_t  sent  [$];
    dma_ring_rd_t state;
    int unsigned  index;
    index = first_index;
    for (int unsigned i = 0; i < count; i++) begin
      tx_cpl_req_t c;
      c = '0;
      c.txq.session = SESS_W'(ring);
      c.desc_index = 16'(index);
      c.msdus = 6'(1 + (i % 2));
      c.cpl.cookie = $urandom;
      c.cpl.sn = SN_W'(100 + i);
      index += c.msdus;
      sent.push_back(c);
      @(negedge clk);
      tba_dma_cpl_valid = 1'b1;
      tba_dma_cpl = with_epoch(c);
      do @(posedge clk); while (!dma_tba_cpl_ready);
      tba_dma_cpl_valid <= 1'b0;
      if (($urandom % 2) == 0) tick($urandom % 30);
    end
    for (int unsigned n = 0; n < count; n++) begin
      logic [127:0] word;
      tx_cpl_t want;
      wait_cpl(TX_CPL_BASE, 4, n, 63, word);
      want = sent[n].cpl;
      want.ring = RING_W'(ring);
      want.msdus = 16'(sent[n].msdus);
      want.phase = 1'b1;
      check(tx_cpl_t'(word) == want, $sformatf("mixed transmit completion %0d", n));
    end
    tick(100);
    table_read(ring, state);
    check(state.hw_index == 16'(index), $sformatf(
          "ring %0d consumer %0d, expected %0d", ring, state.hw_index, index));
  endtask

  task automatic test_mixed();
    logic [7:0] zeros[];
    $display("phase: mixed traffic on every client");
    zeros = new[16 * 32];
    foreach (zeros[k]) zeros[k] = 8'd0;
    mem_write(TX_CPL_BASE, zeros);
    mem_write(RX_CPL_BASE, zeros);
    ring_setup(RING_TX_CPL, TX_CPL_BASE, 4);
    ring_setup(RING_RX_BUF, RX_BUF_BASE, 5);
    ring_setup(RING_RX_CPL, RX_CPL_BASE, 5);
    post_buffers(15, 3);
    fill_descs(RING_VO_BASE, 6, 8, 4);
    doorbell(3, 14);
    fork
      test_data(40, "transmit data beside other clients");
      rx_drain_run(0, 1);
      begin
        tx_cpl_run(3, 0, 4);
        desc_request(3, 0, 8, 1'b0);
        expect_descs(3, RING_VO_BASE, 4, 6, 8, "ring 3 beside other clients");
      end
    join
    qevent_seen.delete();
  endtask

  task automatic test_peak();
    longint unsigned start;
    longint unsigned cycles;
    int unsigned msdus;
    $display("phase: 64-octet MSDUs at %0d cycles of read latency", PEAK_LATENCY);
    msdus = 400;
    lat_min = PEAK_LATENCY;
    lat_max = PEAK_LATENCY;
    ar_ready_pct = 100;
    r_busy_pct = 0;
    data_ready_pct = 100;
    desc_ready_pct = 100;
    fill_descs(RING_BE_BASE, 0, 64, 6);
    ring_setup(4, RING_BE_BASE, 6);
    doorbell(4, 16'(msdus));
    start = cycle;
    fork
      for (int unsigned i = 0; i < msdus / 8; i++) desc_request(4, 0, 8, 1'b0);
      for (int unsigned i = 0; i < msdus; i++) begin
        data_request(DATA_BASE + 40'(i * 'h100 + ($urandom % 256)), 64, i % 16);
      end
      begin
        while (desc_seen.size() < msdus && cycle < start + 200000) begin
          tick();
        end
      end
      check_data("peak-rate data");
    join
    cycles = cycle - start;
    $display(
        "peak: %0d MSDUs in %0d cycles, %0d cycles per MSDU against %0d needed, at most %0d reads outstanding",
        msdus, cycles, cycles / msdus, CYCLES_PER_MSDU_PEAK, reads_out_max);
    check(desc_seen.size() == msdus, "peak-rate descriptors missing");
    check(cycles <= msdus * CYCLES_PER_MSDU_PEAK + PEAK_LATENCY * 2,
          "peak rate not held at the stated latency");
    desc_seen.delete();
  endtask

  // Receive buffer ring entries read with an error are completed in ring order
  task automatic test_ring_error();
    localparam logic [39:0] ERR_RING_BASE = DECERR_BASE + 40'h30_0000;
    localparam logic [39:0] ERR_CPL_BASE = RX_CPL_BASE + 40'h10_0000;
    localparam int unsigned ERR_ENTRIES = 3;
    dma_ring_rd_t state;
    int unsigned errors_before;
    $display("phase: receive buffer ring entries read with DECERR");

    // Start from reset, so no good buffer of an earlier phase waits ahead of them
    tick(2000);
    rst_n <= 1'b0;
    tick(5);
    rst_n <= 1'b1;
    tick(2);
    errors_before = event_count[DMA_EV_RX_RING_ERR];
    ring_setup(RING_RX_CPL, ERR_CPL_BASE, 5);
    ring_setup(RING_RX_BUF, ERR_RING_BASE, 5);
    doorbell(RING_RX_BUF, ERR_ENTRIES);
    for (int unsigned n = 0; n < ERR_ENTRIES; n++) begin
      logic [127:0] word;
      rx_cpl_t c;
      rx_cpl_t bare;
      wait_cpl(ERR_CPL_BASE, 5, n, 39, word);
      c = rx_cpl_t'(word);
      bare = '0;
      bare.status = RXS_RING_ERR;
      bare.buf_index = 16'(n);
      bare.phase = 1'b1;
      check(c == bare, $sformatf("completion of failed ring slot %0d: %p", n, c));
    end
    tick(200);
    check(event_count[DMA_EV_RX_RING_ERR] - errors_before == ERR_ENTRIES, $sformatf(
          "%0d ring read error events", event_count[DMA_EV_RX_RING_ERR] - errors_before));
    table_read(RING_RX_BUF, state);
    check(state.hw_index == 16'(ERR_ENTRIES) && !state.halted, $sformatf(
          "buffer ring after failed entries %p", state));
  endtask

  // Post buffers of a restarted ring, from slot 0 of its own base
  task automatic post_ring_buffers(input logic [39:0] base, input int unsigned first_slot,
                                   input int unsigned count, input int unsigned index_base);
    logic [7:0] bytes[];
    bytes = new[16];
    for (int unsigned i = 0; i < count; i++) begin
      rxbuf_t b;
      rx_buf_entry_t e;
      b.addr = RX_DATA_BASE + RX_BUF_STRIDE * (64 + first_slot + i);
      b.index = index_base + first_slot + i;
      e = '0;
      e.addr_low = b.addr[31:0];
      e.addr_high = 32'(b.addr[39:32]);
      e.buf_index = 16'(b.index);
      foreach (bytes[k]) bytes[k] = e[8*k+:8];
      mem_write(base + 16 * (first_slot + i), bytes);
      buffers.push_back(b);
    end
    doorbell(RING_RX_BUF, first_slot + count);
  endtask

  // A buffer ring write discards fetched buffers, and MPDUs reserved before it
  // are written to buffers of the new ring
  task automatic test_ring_restart();
    localparam logic [39:0] NEW_RING_BASE = RX_BUF_BASE + 40'h1_0000;
    localparam logic [39:0] RESTART_CPL_BASE = RX_CPL_BASE + 40'h20_0000;
    localparam int unsigned RESERVED = 3;
    localparam int unsigned NEW_BUFFERS = 5;
    logic [7:0] zeros[];
    stage_entry_t early;
    stage_entry_t entries[$];
    rxbuf_t early_buffer;
    dma_ring_rd_t state;
    ring_entry_t off;
    int unsigned guard;
    int unsigned ring_errors_before;
    $display("phase: receive buffer ring written again with buffers fetched and in flight");
    tick(2000);
    rst_n <= 1'b0;
    tick(5);
    rst_n <= 1'b1;
    tick(2);
    buffers.delete();
    rx_posted = 0;
    lat_min = 4;
    lat_max = 60;
    ring_errors_before = event_count[DMA_EV_RX_RING_ERR];
    zeros = new[16 * 32];
    foreach (zeros[k]) zeros[k] = 8'd0;
    mem_write(RESTART_CPL_BASE, zeros);
    ring_setup(RING_RX_CPL, RESTART_CPL_BASE, 5);
    ring_setup(RING_RX_BUF, RX_BUF_BASE, 5);

    // Fetch eight buffers of the first ring, reserve three and drain one of them
    post_buffers(8, 999);
    tick(300);
    @(negedge clk);
    for (int unsigned i = 0; i < RESERVED; i++) begin
      dag_dma_buf_take = 1'b1;
      @(negedge clk);
    end
    dag_dma_buf_take = 1'b0;
    early = make_entry(90, 1'b0, 1'b0, 39);
    stage_send(early);
    early_buffer = buffers.pop_front();

    // Leave four more entry reads in flight across the disabling write
    lat_min = 300;
    lat_max = 300;
    post_buffers(4, 999);
    guard = 0;
    while (reads_out == 0 && guard < 200) begin
      tick();
      guard++;
    end
    check(reads_out != 0, "no buffer ring read in flight at the ring write");
    off = '0;
    off.base = RX_BUF_BASE;
    off.size_exp = 4'd5;
    table_write(TBL_RING, RING_RX_BUF, 128'(off));
    buffers.delete();
    tick(2);
    check(!dma_dag_buf_avail, "fetched buffers still counted after the ring write");
    tick(400);
    lat_min = 4;
    lat_max = 60;
    check(!dma_dag_buf_avail, "buffers of reads in flight counted after the ring write");
    table_read(RING_RX_BUF, state);
    check(state.hw_index == 16'd1 && state.host_index == 16'd12, $sformatf(
          "disabled buffer ring indices %p, expected 1 taken of 12", state));

    // The new ring first covers the two reservations left, then counts again
    ring_setup(RING_RX_BUF, NEW_RING_BASE, 5);
    table_read(RING_RX_BUF, state);
    check(state.hw_index == 16'd0 && state.host_index == 16'd0, $sformatf(
          "buffer ring indices after it is enabled again %p", state));
    post_ring_buffers(NEW_RING_BASE, 0, RESERVED - 1, 2000);
    tick(300);
    check(!dma_dag_buf_avail, "reserved MPDUs not charged to the new ring");
    post_ring_buffers(NEW_RING_BASE, RESERVED - 1, NEW_BUFFERS - RESERVED + 1, 2000);
    tick(300);
    check(dma_dag_buf_avail, "buffers of the new ring not counted");
    @(negedge clk);
    for (int unsigned i = 0; i < NEW_BUFFERS - RESERVED + 1; i++) begin
      check(dma_dag_buf_avail, $sformatf("new-ring buffer %0d not counted", i));
      dag_dma_buf_take = 1'b1;
      @(negedge clk);
    end
    dag_dma_buf_take = 1'b0;
    tick();
    check(!dma_dag_buf_avail, "more buffers counted than the new ring holds");

    // The MPDU drained before the write kept its old buffer
    begin
      logic [127:0] word;
      rx_cpl_t c;
      wait_cpl(RESTART_CPL_BASE, 5, 0, 39, word);
      c = rx_cpl_t'(word);
      check(c.buf_index == 16'(early_buffer.index) && c.sn == early.hdr.sn, $sformatf(
            "MPDU drained before the ring write: completion %p", c));
    end

    // Every later MPDU goes to a buffer of the new ring, in ring order
    for (int unsigned i = 0; i < NEW_BUFFERS; i++) begin
      entries.push_back(make_entry(120 + 40 * i, 1'b0, 1'b0, 40 + i));
    end
    foreach (entries[i]) stage_send(entries[i]);
    foreach (entries[i]) begin
      logic [127:0] word;
      rx_cpl_t c;
      rxbuf_t b;
      b = buffers.pop_front();
      wait_cpl(RESTART_CPL_BASE, 5, i + 1, 39, word);
      c = rx_cpl_t'(word);
      check(c.buf_index == 16'(b.index) && c.status == RXS_OK && c.sn == entries[i].hdr.sn,
            $sformatf("MPDU %0d after the ring write: completion %p, expected buffer %0d", i, c,
                      b.index));
      for (int k = 0; k < entries[i].data.size(); k++) begin
        if (mem_byte(b.addr + k) != entries[i].data[k]) begin
          check(1'b0, $sformatf("MPDU %0d octet %0d in buffer %0d", i, k, b.index));
          break;
        end
      end
    end
    tick(200);
    table_read(RING_RX_BUF, state);
    check(state.hw_index == 16'(NEW_BUFFERS), $sformatf(
          "buffer ring consumer %0d, expected %0d", state.hw_index, NEW_BUFFERS));
    check(event_count[DMA_EV_RX_RING_ERR] == ring_errors_before,
          "ring read error raised by the ring write");
    $display("restart: %0d MPDUs written to buffers of the new ring", NEW_BUFFERS);
  endtask

  // A completion of a category ring waits for room in the completion ring while the host
  // disables and enables that ring. It is still written, and the new ring's index stays.
  task automatic test_restart_waiting_cpl();
    localparam logic [39:0] WAIT_CPL_BASE = TX_CPL_BASE + 40'h30_0000;
    localparam int unsigned WAIT_CPL_EXP = 2;
    localparam int unsigned WAIT_CPL_SLOTS = 1 << WAIT_CPL_EXP;
    logic [7:0] zeros[];
    logic [127:0] word;
    tx_cpl_req_t c;
    tx_cpl_req_t held;
    tx_cpl_t written;
    dma_ring_rd_t state;
    ring_entry_t off;
    $display("phase: a category ring disabled and enabled while its completion waits for room");
    zeros = new[16 * WAIT_CPL_SLOTS];
    foreach (zeros[k]) zeros[k] = 8'd0;
    mem_write(WAIT_CPL_BASE, zeros);
    ring_setup(RING_TX_CPL, WAIT_CPL_BASE, WAIT_CPL_EXP);
    ring_setup(1, RING_BE_BASE, 6);

    // Fill the completion ring with completions of ring 1
    for (int unsigned i = 0; i < WAIT_CPL_SLOTS; i++) begin
      c = '0;
      c.txq.session = 8'd1;
      c.desc_index = 16'(i);
      c.msdus = 6'd1;
      c.cpl.cookie = 32'hC0FF_EE10 + 32'(i);
      @(negedge clk);
      tba_dma_cpl_valid = 1'b1;
      tba_dma_cpl = with_epoch(c);
      do @(posedge clk); while (!dma_tba_cpl_ready);
      tba_dma_cpl_valid <= 1'b0;
    end
    for (int unsigned i = 0; i < WAIT_CPL_SLOTS; i++) begin
      wait_cpl(WAIT_CPL_BASE, WAIT_CPL_EXP, i, 63, word);
    end
    tick(100);
    table_read(1, state);
    check(state.hw_index == 16'(WAIT_CPL_SLOTS), $sformatf(
          "ring 1 consumer %0d before the restarts", state.hw_index));

    // Resolve one more completion before the restarts, and offer it while the ring is full
    c = '0;
    c.txq.session = 8'd1;
    c.desc_index = 16'(WAIT_CPL_SLOTS);
    c.msdus = 6'd2;
    c.cpl.cookie = 32'hC0FF_EE20;
    held = with_epoch(c);
    fork
      begin
        @(negedge clk);
        tba_dma_cpl_valid = 1'b1;
        tba_dma_cpl = held;
        do @(posedge clk); while (!dma_tba_cpl_ready);
        tba_dma_cpl_valid <= 1'b0;
      end
      begin
        tick(200);
        word = ring_slot(WAIT_CPL_BASE, 0);
        check(word[63] == 1'b1, "completion ring overwritten while full");

        // Disable and enable ring 1, two writes of its entry
        off = '0;
        off.base = RING_BE_BASE;
        off.size_exp = 4'd6;
        table_write(TBL_RING, 1, 128'(off));
        ring_setup(1, RING_BE_BASE, 6);
        tick(20);
        table_read(1, state);
        check(state.ring.valid && state.hw_index == 16'd0, $sformatf(
              "ring 1 after it is enabled again %p", state));
        doorbell(RING_TX_CPL, WAIT_CPL_SLOTS);
      end
    join

    // Check that the waiting completion is written and leaves the new ring at slot 0
    wait_cpl(WAIT_CPL_BASE, WAIT_CPL_EXP, WAIT_CPL_SLOTS, 63, word);
    written = tx_cpl_t'(word);
    check(written.cookie == 32'hC0FF_EE20, $sformatf(
          "completion written after the restarts: %p", written));
    tick(200);
    table_read(1, state);
    check(state.hw_index == 16'd0, $sformatf(
          "completion of the old ring moved the new ring's consumer to %0d", state.hw_index));
    $display("restart: completion of the old ring written, new ring consumer %0d",
             state.hw_index);
  endtask

  initial begin
    idle_inputs();
    rst_n = 1'b0;
    tick(5);
    rst_n <= 1'b1;
    tick(2);
    $display("phase: ring set-up");
    setup_rings();
    test_descriptors();
    test_descriptor_error();
    test_data(60, "transmit data with backpressure and errors");
    test_tx_completions();
    test_cpl_halt_inflight();
    test_out_of_order();
    test_session_rewrite("new SSN far from the earlier SNs", 100, 2000, 1'b0);
    test_session_rewrite("new SSN inside the earlier window", 300, 302, 1'b0);
    test_session_rewrite("new SSN equal to the earlier one, written three times", 4094, 4094,
                         1'b1);
    test_session_chain();
    test_receive();
    test_reset();
    test_mixed();
    test_peak();
    test_ring_error();
    test_ring_restart();
    test_restart_waiting_cpl();
    tick(20);
    if (errors == 0) begin
      $display("PASS tb_clm_dma (%0d reads, %0d writes)", ar_count, aw_count);
      $finish;
    end else begin
      $display("FAIL tb_clm_dma with %0d errors", errors);
      $fatal(1, "tb_clm_dma failed");
    end
  end

endmodule
