// PHY and host memory models against a scripted MAC

module tb_bench_models;
  import clm_pkg::*;
  import tb_air_pkg::*;

  logic clk;
  logic rst_n;

  logic mac_phy_txstart_valid;
  txvector_t mac_phy_txvector;
  logic phy_mac_txstart_ready;
  logic mac_phy_tx_valid;
  logic [63:0] mac_phy_tx_data;
  logic mac_phy_tx_last;
  logic phy_mac_tx_ready;
  logic phy_mac_txend;
  logic phy_mac_rxstart;
  rxvector_t phy_mac_rxvector;
  logic phy_mac_rx_valid;
  logic [63:0] phy_mac_rx_data;
  logic mac_phy_rx_ready;
  logic phy_mac_rxend;
  rxend_error_e phy_mac_rxend_error;
  logic phy_mac_cca_busy;

  logic mac_mem_aw_valid;
  axi_ax_t mac_mem_aw;
  logic mem_mac_aw_ready;
  logic mac_mem_w_valid;
  axi_w_t mac_mem_w;
  logic mem_mac_w_ready;
  logic mem_mac_b_valid;
  axi_b_t mem_mac_b;
  logic mac_mem_b_ready;
  logic mac_mem_ar_valid;
  axi_ax_t mac_mem_ar;
  logic mem_mac_ar_ready;
  logic mem_mac_r_valid;
  axi_r_t mem_mac_r;
  logic mac_mem_r_ready;

  tb_phy_model u_phy (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mac_phy_txstart_valid(mac_phy_txstart_valid),
      .mac_phy_txvector     (mac_phy_txvector),
      .phy_mac_txstart_ready(phy_mac_txstart_ready),
      .mac_phy_tx_valid     (mac_phy_tx_valid),
      .mac_phy_tx_data      (mac_phy_tx_data),
      .mac_phy_tx_last      (mac_phy_tx_last),
      .phy_mac_tx_ready     (phy_mac_tx_ready),
      .phy_mac_txend        (phy_mac_txend),
      .phy_mac_rxstart      (phy_mac_rxstart),
      .phy_mac_rxvector     (phy_mac_rxvector),
      .phy_mac_rx_valid     (phy_mac_rx_valid),
      .phy_mac_rx_data      (phy_mac_rx_data),
      .mac_phy_rx_ready     (mac_phy_rx_ready),
      .phy_mac_rxend        (phy_mac_rxend),
      .phy_mac_rxend_error  (phy_mac_rxend_error),
      .phy_mac_cca_busy     (phy_mac_cca_busy)
  );

  tb_axi_mem u_mem (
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

  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint cycle = 0;
  always_ff @(posedge clk) cycle <= cycle + 1;

  int unsigned errors = 0;
  octets_t rx_octets;
  longint rxend_seen = -1;
  longint rxstart_seen = -1;

  function automatic void fail(input string what);
    errors++;
    $display("[%0d] ERROR %s", cycle, what);
  endfunction

  // Collect what the PHY delivers
  always @(posedge clk) begin
    if (phy_mac_rxstart) begin
      rx_octets.delete();
      rxstart_seen = cycle;
    end
    if (phy_mac_rx_valid) begin
      for (int i = 0; i < 8; i++) rx_octets.push_back(phy_mac_rx_data[8*i+:8]);
    end
    if (phy_mac_rxend) rxend_seen = cycle;
  end

  // Send a PSDU through the transmit port; drop valid at beat gap_beat
  task automatic mac_send(input phy_rate_t rate, input octets_t psdu, input bit sifs,
                          input int gap_beat = -1);
    int unsigned beats;
    int unsigned beat;
    mac_phy_txvector <= '{
        rate: rate,
        apep_length: 20'(psdu.size()),
        psdu_length: PSDU_LEN_W'(psdu.size()),
        sifs_start: sifs,
        tx_power: 8'd0
    };
    mac_phy_txstart_valid <= 1'b1;
    do @(posedge clk); while (!phy_mac_txstart_ready);
    mac_phy_txstart_valid <= 1'b0;
    beats = (psdu.size() + 7) / 8;
    beat  = 0;
    while (beat < beats) begin
      logic [63:0] data;
      data = '0;
      for (int i = 0; i < 8; i++) begin
        if (8 * beat + i < psdu.size()) data[8*i+:8] = psdu[8*beat+i];
      end
      mac_phy_tx_valid <= (beat != gap_beat);
      mac_phy_tx_data  <= data;
      mac_phy_tx_last  <= (beat == beats - 1);
      @(posedge clk);
      if (phy_mac_tx_ready && mac_phy_tx_valid) beat++;
      if (beat == gap_beat && !mac_phy_tx_valid) gap_beat = -1;
    end
    mac_phy_tx_valid <= 1'b0;
    mac_phy_tx_last  <= 1'b0;
  endtask

  // A-MPDU of count QoS data MPDUs to the peer
  function automatic octets_t make_ampdu(input phy_rate_t rate, input int unsigned count,
                                         input logic [11:0] sn0);
    octets_t psdu;
    for (int i = 0; i < count; i++) begin
      push_subframe(psdu, qos_data_frame(
                    u_phy.peer_addr, u_phy.mac_addr, sn0 + 12'(i), 4'd5, 300 + 40 * i, 8'(i)),
                    1'b0);
    end
    push_eof_padding(psdu, psdu_padded(rate, psdu.size()));
    return psdu;
  endfunction

  task automatic check_phy();
    phy_rate_t rate;
    octets_t psdu;
    octets_t want;
    longint start;
    longint txend_at;
    int unsigned base_errors;

    // A-MPDU out, block ack back at SIFS
    $display("[%0d] bench: A-MPDU through the PHY model, block ack from the peer", cycle);
    rate = vht_rate(7, 2, BW_40, 1'b1, 1'b1);
    psdu = make_ampdu(rate, 4, 12'd4094);
    u_phy.peer_open_session(4'd5, 12'd4094);
    base_errors = u_phy.errors;
    start = cycle;
    mac_send(rate, psdu, 1'b0);
    wait (phy_mac_txend);
    txend_at = cycle;

    // Expect the TXOP-start check to flag this start, which comes before AIFS
    if (u_phy.errors != base_errors + 1) fail("TXOP start before AIFS not flagged once");
    u_phy.errors = base_errors;
    if (u_phy.tx_psdu != psdu) fail("recorded PSDU differs from the one sent");
    if (txend_at - start < ppdu_cycles(
            rate, psdu.size()
        ) || txend_at - start > ppdu_cycles(
            rate, psdu.size()
        ) + 8) begin
      fail($sformatf(
           "transmit end after %0d cycles, PPDU time %0d",
           txend_at - start,
           ppdu_cycles(
               rate, psdu.size()
           )
           ));
    end
    wait (rxend_seen > txend_at);
    want = block_ack_frame(u_phy.mac_addr, u_phy.peer_addr, 4'd5, 12'd4094, 64'hF, 16'd0);
    while (rx_octets.size() > want.size()) void'(rx_octets.pop_back());
    if (rx_octets != want) begin
      fail("block ack from the peer differs");
      foreach (want[i]) $display("  octet %0d got %h want %h", i, rx_octets[i], want[i]);
    end
    if (rxstart_seen - txend_at != SIFS_CYC + NONHT_PREAMBLE_CYC) begin
      fail($sformatf("response receive start %0d cycles after transmit end", rxstart_seen - txend_at
           ));
    end
    if (rxend_seen - txend_at != SIFS_CYC + ppdu_cycles(nonht_rate(4'd7), 32)) begin
      fail($sformatf("response receive end %0d cycles after transmit end", rxend_seen - txend_at));
    end

    // Responses inside and outside the bound
    $display("[%0d] bench: SIFS starts within and past 640 cycles", cycle);
    repeat (10) @(posedge clk);
    base_errors = u_phy.errors;
    u_phy.send_ppdu(nonht_rate(4'd4), qos_data_frame(
                    u_phy.mac_addr, u_phy.peer_addr, 12'd1, 4'd0, 40, 8'd0));
    repeat (300) @(posedge clk);
    mac_send(nonht_rate(4'd4), ack_frame(u_phy.peer_addr, 16'd0), 1'b1);
    wait (phy_mac_txend);
    @(posedge clk);
    if (u_phy.errors != base_errors) fail("response at 300 cycles flagged");
    if (u_phy.last_txstart_latency < 300 || u_phy.last_txstart_latency > 310) begin
      fail($sformatf("measured latency %0d", u_phy.last_txstart_latency));
    end
    u_phy.send_ppdu(nonht_rate(4'd4), qos_data_frame(
                    u_phy.mac_addr, u_phy.peer_addr, 12'd2, 4'd0, 40, 8'd0));
    repeat (700) @(posedge clk);
    mac_send(nonht_rate(4'd4), ack_frame(u_phy.peer_addr, 16'd0), 1'b1);
    wait (phy_mac_txend);
    @(posedge clk);
    if (u_phy.errors != base_errors + 1) fail("late response not flagged");
    u_phy.errors = base_errors;

    // Underrun
    $display("[%0d] bench: underrun detection", cycle);
    base_errors = u_phy.errors;
    repeat (100) @(posedge clk);
    mac_send(rate, make_ampdu(rate, 2, 12'd0), 1'b0, 5);
    wait (phy_mac_txend);
    @(posedge clk);
    if (u_phy.underruns == 0) fail("underrun not detected");
    u_phy.errors = base_errors;
  endtask

  task automatic check_memory();
    logic [127:0] data;
    axi_resp_e resp;
    $display("[%0d] bench: host memory write, read back and SLVERR", cycle);
    u_mem.set_error_range(40'h00_0009_0000, 40'h00_0009_0FFF, AXI_RESP_SLVERR);
    mac_mem_aw <= '{
        id: 4'd1,
        addr: 40'h00_0001_0000,
        len: 8'd3,
        size: 3'd4,
        burst: 2'b01,
        cache: 4'd0,
        prot: 3'd0
    };
    mac_mem_aw_valid <= 1'b1;
    do @(posedge clk); while (!mem_mac_aw_ready);
    mac_mem_aw_valid <= 1'b0;
    for (int b = 0; b < 4; b++) begin
      mac_mem_w <= '{data: {4{32'(b + 32'hA0)}}, strb: '1, last: b == 3};
      mac_mem_w_valid <= 1'b1;
      do @(posedge clk); while (!mem_mac_w_ready);
    end
    mac_mem_w_valid <= 1'b0;
    do @(posedge clk); while (!mem_mac_b_valid);
    if (mem_mac_b.resp != AXI_RESP_OKAY || mem_mac_b.id != 4'd1) fail("write response");
    if (u_mem.peek_word32(40'h00_0001_0030) != 32'hA3) fail("written data");

    for (int k = 0; k < 2; k++) begin
      mac_mem_ar <= '{
          id: 4'(k),
          addr: k ? 40'h00_0009_0000 : 40'h00_0001_0000,
          len: 8'd3,
          size: 3'd4,
          burst: 2'b01,
          cache: 4'd0,
          prot: 3'd0
      };
      mac_mem_ar_valid <= 1'b1;
      do @(posedge clk); while (!mem_mac_ar_ready);
    end
    mac_mem_ar_valid <= 1'b0;
    for (int beat = 0; beat < 8; beat++) begin
      do @(posedge clk); while (!mem_mac_r_valid);
      if (mem_mac_r.id == 4'd0 && mem_mac_r.data[31:0] > 32'hA3) fail("read data");
      if (mem_mac_r.id == 4'd1 && mem_mac_r.resp != AXI_RESP_SLVERR) fail("SLVERR not injected");
    end
    if (u_mem.protocol_errors != 0) fail("host memory protocol errors");

    // Drop reads in flight at reset
    $display("[%0d] bench: reset drops reads in flight", cycle);
    u_mem.latency_min = 50;
    u_mem.latency_max = 60;
    mac_mem_ar <= '{
        id: 4'd2,
        addr: 40'h00_0001_0000,
        len: 8'd3,
        size: 3'd4,
        burst: 2'b01,
        cache: 4'd0,
        prot: 3'd0
    };
    mac_mem_ar_valid <= 1'b1;
    do @(posedge clk); while (!mem_mac_ar_ready);
    mac_mem_ar_valid <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (100) begin
      @(posedge clk);
      if (mem_mac_r_valid) fail("read data after reset");
    end
    if (u_mem.dropped_at_reset != 1)
      fail($sformatf("%0d transactions dropped at reset", u_mem.dropped_at_reset));
  endtask

  initial begin
    rst_n = 1'b0;
    mac_phy_txstart_valid = 1'b0;
    mac_phy_txvector = '0;
    mac_phy_tx_valid = 1'b0;
    mac_phy_tx_data = '0;
    mac_phy_tx_last = 1'b0;
    mac_phy_rx_ready = 1'b0;
    mac_mem_aw_valid = 1'b0;
    mac_mem_aw = '0;
    mac_mem_w_valid = 1'b0;
    mac_mem_w = '0;
    mac_mem_b_ready = 1'b1;
    mac_mem_ar_valid = 1'b0;
    mac_mem_ar = '0;
    mac_mem_r_ready = 1'b1;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    mac_phy_rx_ready <= 1'b1;
    repeat (5) @(posedge clk);
    fork
      begin
        check_phy();
        check_memory();
      end
      begin
        repeat (2000000) @(posedge clk);
        fail("watchdog");
      end
    join_any
    errors += u_phy.errors;
    if (errors == 0) begin
      $display("PASS bench_models");
      $finish;
    end else begin
      $display("FAIL bench_models: %0d errors", errors);
      $fatal(1, "bench_models failed");
    end
  end

endmodule
