// One direction of the loopback medium

module tb_loop_link
  import clm_pkg::*;
  import tb_air_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Transmit port of the sending block
    input  logic             mac_phy_txstart_valid,
    input  txvector_t        mac_phy_txvector,
    output logic             phy_mac_txstart_ready,
    input  logic             mac_phy_tx_valid,
    input  logic      [63:0] mac_phy_tx_data,
    input  logic             mac_phy_tx_last,
    output logic             phy_mac_tx_ready,
    output logic             phy_mac_txend,

    // Receive port of the other block
    output logic                phy_mac_rxstart,
    output rxvector_t           phy_mac_rxvector,
    output logic                phy_mac_rx_valid,
    output logic         [63:0] phy_mac_rx_data,
    input  logic                mac_phy_rx_ready,
    output logic                phy_mac_rxend,
    output rxend_error_e        phy_mac_rxend_error,

    // Shared medium view
    input  logic         sender_cca_busy,
    input  logic         sender_rx_active,
    input  logic [63:0]  sender_last_rxend,
    input  logic         receiver_tx_busy,
    input  logic [63:0]  reverse_air_end,
    output logic         air_busy,
    output logic         tx_busy,
    output logic         rx_active,
    output logic [63:0]  receiver_last_rxend,
    output logic [63:0]  air_end
);

  localparam int unsigned RESPONSE_BOUND_CYC = 640;
  localparam int unsigned PHY_LEAD_CYC = SIFS_CYC - RESPONSE_BOUND_CYC;
  localparam int unsigned BLOCK_ACK_LEN = 32;

  // Error mix, per mille, and the log
  int unsigned fcs_per_mille = 0;
  int unsigned delim_per_mille = 0;
  int unsigned ba_lost_per_mille = 0;
  int log_fd = 0;
  string name = "link";
  bit trace = 1'b0;

  int unsigned ppdus = 0;
  int unsigned ppdus_delivered = 0;
  int unsigned mpdus_seen = 0;
  int unsigned fcs_corrupted = 0;
  int unsigned delims_corrupted = 0;
  int unsigned block_acks = 0;
  int unsigned block_acks_lost = 0;
  int unsigned collisions = 0;
  int unsigned early_starts = 0;
  int unsigned same_slot_starts = 0;
  bit cca_seen = 1'b0;
  longint medium_idle_since = 0;
  int unsigned errors = 0;
  longint cycle = 0;

  // Transmit state
  bit tx_active = 1'b0;
  bit tx_valid_prev = 1'b0;
  longint txreq_rise = -1;
  txvector_t tx_vector;
  longint preamble_start;
  longint data_start;
  longint ppdu_end;
  int unsigned beats_total;
  int unsigned beats_taken;
  logic [7:0] clean[$];
  logic [7:0] flips[int unsigned];

  // Delimiter walk over the clean PSDU
  int unsigned parse_pos;
  bit parse_spare;

  // Delivery state
  bit deliver;
  bit lost;
  int unsigned rx_beat;
  bit rx_started;
  bit rx_ended;

  function automatic void fail(input string what);
    errors++;
    $display("[%0d] %s: ERROR %s", cycle, name, what);
    if (log_fd != 0) $fwrite(log_fd, "ERROR %s %0d %s\n", name, cycle, what);
  endfunction

  always_ff @(posedge clk) cycle <= cycle + 1;

  function automatic void report(input string mode);
    $display("[%0d] %s: link %s: %0d PPDUs (%0d heard), %0d MPDUs, %0d bad FCS, %0d bad delimiters, %0d of %0d block acks lost, %0d collisions, %0d starts requested in the cycle CCA rose, %0d starts sooner than SIFS plus two slots after the medium went idle",
             cycle, mode, name, ppdus, ppdus_delivered, mpdus_seen, fcs_corrupted,
             delims_corrupted, block_acks_lost, block_acks, collisions, same_slot_starts,
             early_starts);
  endfunction

  // Take a start request
  task automatic take_request();
    tx_vector = mac_phy_txvector;
    if (tx_vector.sifs_start) begin
      preamble_start = longint'(sender_last_rxend) + SIFS_CYC;
      if (cycle > preamble_start - PHY_LEAD_CYC) begin
        fail($sformatf("SIFS start taken %0d cycles after receive end",
                       cycle - longint'(sender_last_rxend)));
        preamble_start = cycle + PHY_LEAD_CYC;
      end
    end else begin
      preamble_start = cycle + 1;
      // Count starts sooner than the shortest AIFS after the medium went idle
      if (preamble_start - medium_idle_since < SIFS_CYC + 2 * SLOT_CYC) begin
        early_starts++;
        if (log_fd != 0)
          $fwrite(log_fd, "EARLY %s %0d %0d %0d\n", name, ppdus, preamble_start,
                  preamble_start - medium_idle_since);
      end
    end
    if (tx_vector.psdu_length == 0) fail("transmit start with a zero PSDU length");
    data_start = preamble_start + preamble_cycles(tx_vector.rate);
    ppdu_end = preamble_start + ppdu_cycles(tx_vector.rate, tx_vector.psdu_length);
    beats_total = (int'(tx_vector.psdu_length) + 7) / 8;
    beats_taken = 0;
    clean.delete();
    flips.delete();
    parse_pos = 0;
    parse_spare = 1'b0;
    deliver = 1'b0;
    lost = 1'b0;
    rx_beat = 0;
    rx_started = 1'b0;
    rx_ended = 1'b0;
    tx_active = 1'b1;
    if (trace)
      $display("[%0d] %s: take, preamble %0d, data %0d, end %0d, %0d beats", cycle, name,
               preamble_start, data_start, ppdu_end, beats_total);
  endtask

  // Pull one beat and the ready level for the next cycle
  task automatic pull_data();
    longint unsigned symbols_due;
    longint unsigned octets_due;
    if (phy_mac_tx_ready && beats_taken < beats_total) begin
      if (!mac_phy_tx_valid) begin
        if (beats_taken != 0 || cycle >= data_start)
          fail($sformatf("transmit underrun at beat %0d of %0d", beats_taken, beats_total));
      end else begin
        for (int i = 0; i < 8; i++) begin
          if (8 * beats_taken + i < tx_vector.psdu_length) clean.push_back(mac_phy_tx_data[8*i+:8]);
          else if (mac_phy_tx_data[8*i+:8] != 8'h00) fail("nonzero octet past the PSDU end");
        end
        beats_taken++;
        if (mac_phy_tx_last != (beats_taken == beats_total)) fail("misplaced transmit last");
      end
    end
    if (cycle + symbol_cycles(tx_vector.rate) < data_start) symbols_due = 0;
    else
      symbols_due = (cycle + symbol_cycles(tx_vector.rate) - data_start) /
          symbol_cycles(tx_vector.rate) + 1;
    octets_due = (symbols_due * ndbps(tx_vector.rate) + 7) / 8;
    phy_mac_tx_ready <= beats_taken < beats_total && longint'(beats_taken) * 8 < octets_due;
  endtask

  // Draw the errors of one MPDU subframe at its delimiter
  task automatic plan_errors(input int unsigned pos, input int unsigned length);
    int unsigned bit_index;
    mpdus_seen++;
    if (parse_spare) begin
      // The MPDU behind a corrupted delimiter is the resync target, so it stays intact
      parse_spare = 1'b0;
      return;
    end
    if ($urandom_range(999) < delim_per_mille) begin
      bit_index = $urandom_range(31);
      flips[pos+bit_index/8] = 8'(1 << (bit_index % 8));
      delims_corrupted++;
      parse_spare = 1'b1;
      if (log_fd != 0) $fwrite(log_fd, "CORRUPT %s %0d DELIM %0d %0d\n", name, ppdus, pos, bit_index);
    end else if ($urandom_range(999) < fcs_per_mille) begin
      int unsigned octet;
      octet = pos + 4 + $urandom_range(length - 1);
      bit_index = $urandom_range(7);
      flips[octet] = flips.exists(octet) ? flips[octet] ^ 8'(1 << bit_index) : 8'(1 << bit_index);
      fcs_corrupted++;
      if (log_fd != 0) $fwrite(log_fd, "CORRUPT %s %0d FCS %0d %0d\n", name, ppdus, octet, bit_index);
    end
  endtask

  // Walk the delimiters of the collected octets
  task automatic walk_delimiters();
    if (tx_vector.rate.format != FMT_VHT) return;
    while (parse_pos + 4 <= clean.size() || (parse_pos < clean.size() &&
                                              parse_pos + 4 > tx_vector.psdu_length)) begin
      logic [31:0] word;
      int unsigned length;

      // The last 1 to 3 octets of EOF padding hold no delimiter
      if (parse_pos + 4 > tx_vector.psdu_length) begin
        parse_pos = tx_vector.psdu_length;
        break;
      end
      for (int i = 0; i < 4; i++) word[8*i+:8] = clean[parse_pos+i];
      length = int'(word[15:2]);
      if (word[31:24] != DELIM_SIGNATURE || word[23:16] != crc8(word[15:0]) ||
          parse_pos + 4 + length > tx_vector.psdu_length) begin
        fail($sformatf("bad delimiter %h sent at octet %0d", word, parse_pos));
        parse_pos = tx_vector.psdu_length;
        break;
      end
      if (length == 0) begin
        parse_pos += 4;
      end else begin
        plan_errors(parse_pos, length);
        parse_pos = (parse_pos + 4 + length + 3) / 4 * 4;
      end
    end
  endtask

  // Decide at the preamble whether the other block hears the PPDU
  task automatic start_air();
    bit block_ack;
    block_ack = tx_vector.rate.format == FMT_NON_HT && tx_vector.psdu_length == BLOCK_ACK_LEN;
    if (block_ack) block_acks++;
    lost = block_ack && $urandom_range(999) < ba_lost_per_mille;
    if (lost) block_acks_lost++;
    if (receiver_tx_busy) collisions++;
    deliver = !lost && !receiver_tx_busy;
    rx_active <= deliver;
    if (trace) $display("[%0d] %s: on air, heard %0d", cycle, name, deliver);
  endtask

  function automatic longint beat_due(input int unsigned beat);
    return data_start + ((longint'(beat + 1) * 64 + 16 + ndbps(tx_vector.rate) - 1) /
                         ndbps(tx_vector.rate)) * symbol_cycles(tx_vector.rate) -
        symbol_cycles(tx_vector.rate);
  endfunction

  // Drive the other block's receive port
  task automatic drive_receive();
    if (!deliver || rx_ended) return;

    // The other block started to transmit, so it hears nothing more
    if (receiver_tx_busy) begin
      collisions++;
      deliver = 1'b0;
      rx_active <= 1'b0;
      if (rx_started) begin
        phy_mac_rxend <= 1'b1;
        phy_mac_rxend_error <= RXEND_CARRIER_LOST;
        receiver_last_rxend <= 64'(cycle);
        rx_ended = 1'b1;
      end
      if (log_fd != 0) $fwrite(log_fd, "CUT %s %0d %0d\n", name, ppdus, cycle);
      return;
    end

    if (!rx_started) begin
      if (cycle >= data_start - 1) begin
        phy_mac_rxvector <= '{rate: tx_vector.rate, psdu_length: tx_vector.psdu_length,
                              rssi: -8'sd45};
        phy_mac_rxstart <= 1'b1;
        rx_started = 1'b1;
      end
      return;
    end
    if (rx_beat < beats_total) begin
      if (cycle >= beat_due(rx_beat) && beats_taken > rx_beat &&
          (tx_vector.rate.format != FMT_VHT || parse_pos >= 8 * rx_beat + 8 ||
           parse_pos >= tx_vector.psdu_length)) begin
        logic [63:0] data;
        data = '0;
        for (int i = 0; i < 8; i++) begin
          int unsigned octet;
          octet = 8 * rx_beat + i;
          if (octet < tx_vector.psdu_length)
            data[8*i+:8] = clean[octet] ^ (flips.exists(octet) ? flips[octet] : 8'h00);
        end
        if (!mac_phy_rx_ready) fail("receive beat while the other block is not ready");
        phy_mac_rx_valid <= 1'b1;
        phy_mac_rx_data <= data;
        rx_beat++;
      end
      return;
    end
    if (cycle >= ppdu_end - 1) begin
      phy_mac_rxend <= 1'b1;
      receiver_last_rxend <= 64'(cycle);
      rx_active <= 1'b0;
      rx_ended = 1'b1;
    end
  endtask

  // Log the PPDU at its end
  task automatic finish_ppdu();
    if (log_fd != 0) begin
      $fwrite(log_fd, "PPDU %s %0d %0d %0d %0d %h %0d %0d %0d %0d ", name, ppdus, txreq_rise,
              preamble_start, ppdu_end, tx_vector.rate, tx_vector.apep_length,
              tx_vector.psdu_length, tx_vector.sifs_start, deliver);
      foreach (clean[i]) $fwrite(log_fd, "%02h", clean[i]);
      $fwrite(log_fd, "\n");
    end
    if (trace) $display("[%0d] %s: PPDU %0d done", cycle, name, ppdus);
    ppdus++;
    air_end <= 64'(ppdu_end);
    if (deliver) ppdus_delivered++;
    if (rx_started && !rx_ended) fail("PPDU ended before its reception");
    tx_active = 1'b0;
  endtask

  initial begin
    phy_mac_txstart_ready = 1'b0;
    phy_mac_tx_ready = 1'b0;
    phy_mac_txend = 1'b0;
    phy_mac_rxstart = 1'b0;
    phy_mac_rxvector = '0;
    phy_mac_rx_valid = 1'b0;
    phy_mac_rx_data = '0;
    phy_mac_rxend = 1'b0;
    phy_mac_rxend_error = RXEND_OK;
    rx_active = 1'b0;
    air_busy = 1'b0;
    tx_busy = 1'b0;
    receiver_last_rxend = '0;
    air_end = '0;
    preamble_start = 0;
    ppdu_end = 0;
  end

  always @(posedge clk) begin
    bit cca_before;
    cca_before = cca_seen;
    cca_seen = sender_cca_busy;
    phy_mac_txend <= 1'b0;
    phy_mac_rxstart <= 1'b0;
    phy_mac_rx_valid <= 1'b0;
    phy_mac_rxend <= 1'b0;
    phy_mac_rxend_error <= RXEND_OK;
    if (!rst_n) begin
      phy_mac_txstart_ready <= 1'b0;
      phy_mac_tx_ready <= 1'b0;
      tx_active = 1'b0;
      tx_valid_prev = 1'b0;
    end else begin
      // Request edge and the CCA rule. A request that rises in the edge CCA rises was registered
      // before the block could see CCA, so both backoffs ended in one slot and the PPDUs collide.
      // A request that rises once CCA has been seen is an error.
      if (mac_phy_txstart_valid && !tx_valid_prev) begin
        txreq_rise = cycle;
        if (!mac_phy_txvector.sifs_start && sender_cca_busy) begin
          if (!cca_before) begin
            same_slot_starts++;
            if (log_fd != 0) $fwrite(log_fd, "SAMESLOT %s %0d %0d\n", name, ppdus, cycle);
          end else begin
            fail("transmit start requested while CCA is busy");
          end
        end
      end
      tx_valid_prev = mac_phy_txstart_valid && !phy_mac_txstart_ready;

      if (!tx_active) begin
        medium_idle_since = longint'(air_end) > longint'(reverse_air_end) ?
            longint'(air_end) : longint'(reverse_air_end);
        if (mac_phy_txstart_valid && phy_mac_txstart_ready) begin
          take_request();
          phy_mac_txstart_ready <= 1'b0;
        end else begin
          phy_mac_txstart_ready <= !sender_rx_active;
        end
      end else begin
        pull_data();
        walk_delimiters();
        if (cycle == preamble_start) start_air();
        if (cycle >= preamble_start) drive_receive();
        if (cycle == ppdu_end - 1) begin
          if (beats_taken != beats_total) fail("PPDU ended before its data");
          phy_mac_txend <= 1'b1;
        end
        if (cycle >= ppdu_end && (!deliver || rx_ended)) finish_ppdu();
      end
    end

    // Medium view for the next cycle
    air_busy <= tx_active && cycle + 1 >= preamble_start && cycle + 1 < ppdu_end;
    tx_busy  <= tx_active;
  end

endmodule
