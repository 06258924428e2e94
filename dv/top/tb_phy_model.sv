// PHY and peer station model

module tb_phy_model
  import clm_pkg::*;
  import tb_air_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic             mac_phy_txstart_valid,
    input  txvector_t        mac_phy_txvector,
    output logic             phy_mac_txstart_ready,
    input  logic             mac_phy_tx_valid,
    input  logic      [63:0] mac_phy_tx_data,
    input  logic             mac_phy_tx_last,
    output logic             phy_mac_tx_ready,
    output logic             phy_mac_txend,

    output logic                phy_mac_rxstart,
    output rxvector_t           phy_mac_rxvector,
    output logic                phy_mac_rx_valid,
    output logic         [63:0] phy_mac_rx_data,
    input  logic                mac_phy_rx_ready,
    output logic                phy_mac_rxend,
    output rxend_error_e        phy_mac_rxend_error,
    output logic                phy_mac_cca_busy
);

  localparam int unsigned RESPONSE_BOUND_CYC = 640;
  localparam int unsigned PHY_LEAD_CYC = SIFS_CYC - RESPONSE_BOUND_CYC;

  typedef enum logic [1:0] {
    TX_IDLE,
    TX_DATA,
    TX_TAIL
  } tx_state_e;

  // Peer identity and behaviour
  // Octet 0 sits in bits 7:0, so the peer and own addresses go on air as
  // 02:11:00:00:00:02 and 02:11:00:00:00:01, both individual
  logic        [47:0] peer_addr = 48'h02_00_00_00_11_02;
  logic        [47:0] mac_addr = 48'h01_00_00_00_11_02;
  logic        [ 7:0] peer_basic_rates = 8'hFF;
  bit                 peer_answers = 1'b1;
  int unsigned        lost_response_percent = 0;
  int unsigned        peer_loss_percent = 0;
  int unsigned        corrupt_response_percent = 0;
  int unsigned        cca_external = 0;
  longint             cca_window_from                   [ $];
  longint             cca_window_to                     [ $];
  logic               cca_scheduled = 1'b0;
  bit                 collide_next = 1'b0;
  int unsigned        peer_drop_sns                     [ $];
  int unsigned        peer_lose_sns                     [ $];
  int unsigned        peer_ignore_rts = 0;
  int unsigned        lost_response_psdus               [ $];
  int unsigned        lost_ack_keys                     [ $];
  bit                 symbol_burst = 1'b0;

  // Peer recipient scoreboard per TID
  logic        [11:0] peer_win_start                    [16];
  logic        [63:0] peer_bitmap                       [16];
  bit                 peer_session                      [16];

  // Second peer, answered only while its address is set
  logic        [47:0] peer2_addr = '0;
  logic        [11:0] peer2_win_start                   [16];
  logic        [63:0] peer2_bitmap                      [16];
  bit                 peer2_session                     [16];
  bit                 rx_second = 1'b0;

  // Counters and checks
  int unsigned        psdus_sent = 0;
  int unsigned        responses_sent = 0;
  int unsigned        underruns = 0;
  int unsigned        errors = 0;
  int unsigned        beats_unready = 0;
  bit                 reset_seen = 1'b0;
  int unsigned        peer_mpdus_good = 0;
  int unsigned        peer_mpdus_bad = 0;
  longint             cycle = 0;
  longint             last_rxend_cycle = -1000000;
  longint             last_txreq_rise = -1;
  int unsigned        same_slot_starts = 0;
  longint             last_same_slot_start = -1;
  bit                 cca_seen = 1'b0;
  longint             last_txstart_latency = -1;
  longint             last_txend_cycle = -1;
  bit                 rx_active = 1'b0;
  bit                 tx_active = 1'b0;
  int                 events_fd = 0;
  int                 psdu_fd = 0;
  int                 peer_fd = 0;

  // Last transmitted PSDU
  txvector_t          tx_vector;
  octets_t            tx_psdu;
  longint             tx_preamble_start;
  longint             tx_request_cycle;
  tx_state_e          tx_state;
  longint             tx_data_start;
  int unsigned        tx_beats_total;
  int unsigned        tx_beats_taken;
  bit                 tx_valid_prev = 1'b0;

  function automatic void fail(input string what);
    errors++;
    $display("[%0d] phy: ERROR %s", cycle, what);
    if (events_fd != 0) $fwrite(events_fd, "ERROR %0d %s\n", cycle, what);
  endfunction

  function automatic void note(input string what);
    if (events_fd != 0) $fwrite(events_fd, "%s\n", what);
  endfunction

  function automatic void open_files(input string out_dir);
    events_fd = $fopen({out_dir, "/phy_events.txt"}, "w");
    psdu_fd   = $fopen({out_dir, "/tx_psdu.txt"}, "w");
    peer_fd   = $fopen({out_dir, "/peer_rx.txt"}, "w");
  endfunction

  function automatic void close_files();
    if (events_fd != 0) $fclose(events_fd);
    if (psdu_fd != 0) $fclose(psdu_fd);
    if (peer_fd != 0) $fclose(peer_fd);
    events_fd = 0;
    psdu_fd   = 0;
    peer_fd   = 0;
  endfunction

  function automatic void peer_open_session(input logic [3:0] tid, input logic [11:0] ssn);
    peer_session[tid] = 1'b1;
    peer_win_start[tid] = ssn;
    peer_bitmap[tid] = '0;
  endfunction

  function automatic void peer2_open_session(input logic [3:0] tid, input logic [11:0] ssn);
    peer2_session[tid] = 1'b1;
    peer2_win_start[tid] = ssn;
    peer2_bitmap[tid] = '0;
  endfunction

  // Peer that an address names: 0 the first, 1 the second, -1 neither
  function automatic int peer_index(input logic [47:0] addr);
    if (addr == peer_addr) return 0;
    if (peer2_addr != '0 && addr == peer2_addr) return 1;
    return -1;
  endfunction

  // Update the peer scoreboard with one good MPDU
  function automatic void peer_score(input logic [3:0] tid, input logic [11:0] sn);
    logic [11:0] offset;
    logic [11:0] shift;
    logic [11:0] win_start;
    logic [63:0] bitmap;
    win_start = rx_second ? peer2_win_start[tid] : peer_win_start[tid];
    bitmap = rx_second ? peer2_bitmap[tid] : peer_bitmap[tid];
    offset = sn - win_start;
    if (offset < 12'd64) begin
      bitmap[offset[5:0]] = 1'b1;
    end else if (offset < 12'd2048) begin
      shift = offset - 12'd63;
      bitmap = (shift >= 12'd64) ? '0 : bitmap >> shift;
      win_start = sn - 12'd63;
      bitmap[63] = 1'b1;
    end
    if (rx_second) {peer2_win_start[tid], peer2_bitmap[tid]} = {win_start, bitmap};
    else {peer_win_start[tid], peer_bitmap[tid]} = {win_start, bitmap};
  endfunction

  function automatic void peer_bar(input logic [3:0] tid, input logic [11:0] ssn);
    logic [11:0] shift;
    logic [11:0] win_start;
    logic [63:0] bitmap;
    win_start = rx_second ? peer2_win_start[tid] : peer_win_start[tid];
    bitmap = rx_second ? peer2_bitmap[tid] : peer_bitmap[tid];
    shift = ssn - win_start;
    if (shift != 0 && shift < 12'd2048) begin
      bitmap = (shift >= 12'd64) ? '0 : bitmap >> shift;
      win_start = ssn;
    end
    if (rx_second) {peer2_win_start[tid], peer2_bitmap[tid]} = {win_start, bitmap};
    else {peer_win_start[tid], peer_bitmap[tid]} = {win_start, bitmap};
  endfunction

  always_ff @(posedge clk) cycle <= cycle + 1;
  assign phy_mac_cca_busy = rx_active || (cca_external != 0) || cca_scheduled;

  // Hold CCA busy over a window: the block sees it from edge from to edge to - 1
  function automatic void schedule_cca(input longint from, input longint to);
    cca_window_from.push_back(from);
    cca_window_to.push_back(to);
  endfunction

  always @(posedge clk) begin
    bit busy;
    busy = 1'b0;
    foreach (cca_window_from[i]) begin
      if (cycle + 1 >= cca_window_from[i] && cycle + 1 < cca_window_to[i]) busy = 1'b1;
    end
    cca_scheduled <= busy;
  end

  // Medium as the block must see it, for the TXOP start rule
  localparam int unsigned SLOT_ALIGN_TOL_CYC = 32;
  localparam int unsigned CTS_MIN_CYC = NONHT_PREAMBLE_CYC + 4 * CYC_PER_US;
  localparam logic [15:0] REG_EIFS = 16'h0130;
  localparam logic [15:0] REG_EDCA_BK = 16'h0140;

  typedef enum logic [1:0] {
    IDLE_FROM_BUSY,
    IDLE_FROM_RESET,
    IDLE_FROM_NAV
  } idle_kind_e;

  logic        [3:0] aifsn                   [4];
  int unsigned       eifs_us;
  longint            medium_idle_since = 0;
  bit                idle_after_reset = 1'b1;
  longint            nav_end = 0;
  bit                nav_by_rts = 1'b0;
  longint            rts_deadline = 0;
  bit                eifs_due = 1'b0;
  bit                txop_check_due = 1'b0;
  longint            txop_gap;
  idle_kind_e        txop_idle_kind;
  bit                txop_eifs;

  function automatic void edca_defaults();
    aifsn[AC_BK] = 4'd7;
    aifsn[AC_BE] = 4'd3;
    aifsn[AC_VI] = 4'd2;
    aifsn[AC_VO] = 4'd2;
    eifs_us = 94;
  endfunction

  // Shadow the EDCA registers the test programmed
  function automatic void note_register(input logic [15:0] addr, input logic [31:0] data);
    if (addr >= REG_EDCA_BK && addr <= REG_EDCA_BK + 16'd12 && addr[1:0] == 2'b00) begin
      aifsn[(addr-REG_EDCA_BK)>>2] = data[3:0];
    end else if (addr == REG_EIFS) begin
      eifs_us = int'(data[15:0]);
    end
  endfunction

  function automatic int unsigned aifs_cycles(input int ac);
    return SIFS_CYC + int'(aifsn[ac]) * SLOT_CYC;
  endfunction

  // Category of a QoS data frame or BlockAckReq at offset, or -1
  function automatic int frame_category(input octets_t psdu, input int unsigned offset,
                                        input int unsigned length);
    logic [3:0] tid;
    if (length >= 26 && psdu[offset] == 8'h88) tid = psdu[offset+24][3:0];
    else if (length >= 18 && psdu[offset] == 8'h84) tid = psdu[offset+17][7:4];
    else return -1;
    case (tid[2:0])
      3'd1, 3'd2: return AC_BK;
      3'd0, 3'd3: return AC_BE;
      3'd4, 3'd5: return AC_VI;
      default: return AC_VO;
    endcase
  endfunction

  // Category of the first MPDU of the PSDU just sent
  function automatic int psdu_category();
    int unsigned pos;
    if (tx_vector.rate.format == FMT_NON_HT) return frame_category(tx_psdu, 0, tx_psdu.size());
    pos = 0;
    while (pos + 4 <= tx_psdu.size()) begin
      int unsigned length;
      length = int'({tx_psdu[pos+1], tx_psdu[pos]} >> 2);
      if (length != 0) return frame_category(tx_psdu, pos + 4, length);
      pos += 4;
    end
    return -1;
  endfunction

  // NAV from one good frame of the peer to another receiver
  function automatic void note_one_frame(input octets_t psdu, input int unsigned offset,
                                         input int unsigned length, input longint end_cycle);
    longint nav_until;
    if (length < 14 || !fcs_good(psdu, offset, length)) return;
    if (get_addr(psdu, offset + 4) == mac_addr) return;
    if (psdu[offset] == 8'hE4) begin
      nav_end = end_cycle;
      nav_by_rts = 1'b0;
      return;
    end
    if (get16(psdu, offset + 2) & 16'h8000) return;
    nav_until = end_cycle + longint'(get16(psdu, offset + 2)) * CYC_PER_US;
    if (nav_until > nav_end) begin
      nav_end = nav_until;
      nav_by_rts = (psdu[offset] == 8'hB4);
      rts_deadline = end_cycle + 2 * SIFS_CYC + CTS_MIN_CYC + 2 * SLOT_CYC;
    end
  endfunction

  // NAV and EIFS from one PSDU the peer sent
  function automatic void note_reception(input phy_rate_t rate, input octets_t psdu,
                                         input rxend_error_e error_code);
    int unsigned pos;
    eifs_due = (error_code != RXEND_OK);
    if (error_code != RXEND_OK) return;
    if (rate.format == FMT_NON_HT) begin
      note_one_frame(psdu, 0, psdu.size(), last_rxend_cycle);
      return;
    end
    pos = 0;
    while (pos + 4 <= psdu.size()) begin
      logic [31:0] word;
      int unsigned length;
      for (int i = 0; i < 4; i++) word[8*i+:8] = psdu[pos+i];
      length = int'(word[15:2]);
      if (word[31:24] != DELIM_SIGNATURE || word[23:16] != crc8(
              word[15:0]
          ) || pos + 4 + length > psdu.size()) begin
        pos += 4;
        continue;
      end
      if (length != 0) note_one_frame(psdu, pos + 4, length, last_rxend_cycle);
      pos += 4 + ((length + 3) & ~32'd3);
    end
  endfunction

  // Track when the medium last became idle
  always @(posedge clk) begin
    if (!rst_n) begin
      edca_defaults();
      medium_idle_since <= cycle + 1;
      idle_after_reset <= 1'b1;
      nav_end = 0;
      nav_by_rts = 1'b0;
      eifs_due = 1'b0;
      txop_check_due = 1'b0;
    end else begin
      if (nav_by_rts && cycle >= rts_deadline) begin
        if (rts_deadline < nav_end) nav_end = rts_deadline;
        nav_by_rts = 1'b0;
      end
      // Update after the edge, so that a start taken in the edge that CCA rises is measured
      // from the idle time the block counted
      if (phy_mac_cca_busy || tx_active) begin
        medium_idle_since <= cycle + 1;
        idle_after_reset  <= 1'b0;
      end
    end
  end

  // Note a start outside SIFS: the gap from the medium going idle. The NAV
  // counts whole microseconds, so its end is taken one microsecond early.
  function automatic void note_txop_start(input longint preamble_start);
    longint idle_at;
    idle_at = medium_idle_since;
    txop_idle_kind = idle_after_reset ? IDLE_FROM_RESET : IDLE_FROM_BUSY;
    if (nav_end - longint'(CYC_PER_US) > idle_at) begin
      idle_at = nav_end - longint'(CYC_PER_US);
      txop_idle_kind = IDLE_FROM_NAV;
    end
    txop_gap = preamble_start - idle_at;
    txop_eifs = eifs_due;
    eifs_due = 1'b0;
    txop_check_due = 1'b1;
  endfunction

  // A TXOP starts no earlier than AIFS of its category (EIFS after an
  // erroneous reception) plus whole slots after the medium went idle
  function automatic void check_txop_start();
    int ac;
    longint ifs;
    longint offset;
    string what;
    txop_check_due = 1'b0;
    ac = psdu_category();
    if (ac >= 0) begin
      ifs  = aifs_cycles(ac);
      what = $sformatf("AIFS of AC %0d (AIFSN %0d)", ac, aifsn[ac]);
    end else begin
      ifs = aifs_cycles(0);
      for (int c = 1; c < 4; c++) if (aifs_cycles(c) < ifs) ifs = aifs_cycles(c);
      what = "the shortest AIFS";
    end
    if (txop_eifs) begin
      ifs  = longint'(eifs_us) * CYC_PER_US;
      what = $sformatf("EIFS (%0d us)", eifs_us);
    end
    note($sformatf(
         "TXOP %0d %0d %0d %0d %0d", psdus_sent, tx_preamble_start, txop_gap, ifs, txop_idle_kind));
    if (txop_gap < ifs) begin
      fail($sformatf(
           "PSDU %0d starts a TXOP %0d cycles after the medium went idle, before %s (%0d cycles)",
           psdus_sent,
           txop_gap,
           what,
           ifs
           ));
      return;
    end
    if (txop_idle_kind != IDLE_FROM_BUSY) return;
    offset = (txop_gap - longint'(SIFS_CYC)) % longint'(SLOT_CYC);
    if (txop_eifs && offset > SLOT_ALIGN_TOL_CYC) offset = (txop_gap - ifs) % longint'(SLOT_CYC);
    if (offset > SLOT_ALIGN_TOL_CYC) begin
      fail($sformatf(
           "PSDU %0d starts a TXOP %0d cycles after the medium went idle, %0d cycles off a slot boundary",
           psdus_sent,
           txop_gap,
           offset
           ));
      return;
    end
  endfunction

  // Peer PPDUs queue here and one driver process sends them in order.
  // Callers only post a request and wait, because a module task is inlined at
  // every call site and the nonblocking assignments of each copy cost time
  // in every cycle.
  typedef struct {
    phy_rate_t         rate;
    octets_t           psdu;
    bit                fast;
    int                error_octet;
    rxend_error_e      error_code;
    logic signed [7:0] rssi;
  } rx_request_t;

  rx_request_t rx_request_q[$];
  int unsigned rx_requests_posted = 0;
  int unsigned rx_requests_taken = 0;
  int unsigned rx_requests_done = 0;

  // Drive one PPDU from the peer. Beats follow the air rate unless fast is
  // set. A nonzero error_code ends the reception after error_octet octets.
  task automatic drive_ppdu(input rx_request_t request);
    phy_rate_t rate;
    octets_t psdu;
    bit fast;
    int error_octet;
    rxend_error_e error_code;
    logic signed [7:0] rssi;
    longint start;
    longint data_start;
    longint end_cycle;
    int unsigned beats;
    int unsigned sent_octets;
    rate = request.rate;
    psdu = request.psdu;
    fast = request.fast;
    error_octet = request.error_octet;
    error_code = request.error_code;
    rssi = request.rssi;
    @(posedge clk);
    start = cycle;
    rx_active = 1'b1;
    data_start = start + preamble_cycles(rate);
    end_cycle = start + ppdu_cycles(rate, psdu.size());
    repeat (preamble_cycles(rate) - 1) @(posedge clk);
    phy_mac_rxvector <= '{rate: rate, psdu_length: PSDU_LEN_W'(psdu.size()), rssi: rssi};
    phy_mac_rxstart  <= 1'b1;
    nav_by_rts = 1'b0;
    @(posedge clk);
    phy_mac_rxstart <= 1'b0;
    note($sformatf("RXSTART %0d %h %0d", cycle - 1, rate, rssi));
    beats = (psdu.size() + 7) / 8;
    sent_octets = 0;
    for (int b = 0; b < beats; b++) begin
      logic [63:0] data;
      longint due;
      if (error_code != RXEND_OK && error_octet >= 0 && sent_octets >= error_octet) break;
      if (!fast) begin
        due = data_start + ((longint'(b + 1) * 64 + 16 + ndbps(rate) - 1) / ndbps(rate)) *
            symbol_cycles(rate) - symbol_cycles(rate);
        if (cycle < due) begin
          phy_mac_rx_valid <= 1'b0;
          while (cycle < due) @(posedge clk);
        end
      end
      data = '0;
      for (int i = 0; i < 8; i++) begin
        if (8 * b + i < psdu.size()) data[8*i+:8] = psdu[8*b+i];
      end
      // The PHY never waits, so a beat while the block is in reset is lost
      if (!mac_phy_rx_ready) beats_unready++;
      phy_mac_rx_valid <= 1'b1;
      phy_mac_rx_data  <= data;
      sent_octets += 8;
      @(posedge clk);
    end
    phy_mac_rx_valid <= 1'b0;
    if (error_code == RXEND_OK) begin
      while (cycle < end_cycle - 1) @(posedge clk);
    end
    phy_mac_rxend <= 1'b1;
    phy_mac_rxend_error <= error_code;
    @(posedge clk);
    last_rxend_cycle = cycle - 1;
    phy_mac_rxend <= 1'b0;
    phy_mac_rxend_error <= RXEND_OK;
    rx_active = 1'b0;
    note($sformatf(
         "RXEND %0d %0d %0d %0d",
         last_rxend_cycle,
         error_code,
         psdu.size(),
         error_code == RXEND_OK ? psdu.size() : sent_octets
         ));
    note_reception(rate, psdu, error_code);
  endtask

  // Send a PPDU from the peer and return at its receive end
  task automatic send_ppdu(input phy_rate_t rate, input octets_t psdu, input bit fast = 1'b0,
                           input int error_octet = -1, input rxend_error_e error_code = RXEND_OK,
                           input logic signed [7:0] rssi = -8'sd40);
    int unsigned ticket;
    ticket = rx_requests_posted;
    rx_request_q.push_back('{rate: rate, psdu: psdu, fast: fast, error_octet: error_octet,
                           error_code: error_code, rssi: rssi});
    rx_requests_posted++;
    // Wait on the counter alone. A wait on an expression with the local ticket
    // gives every inlined copy of this task its own trigger, and all of them
    // are evaluated in every time step.
    while (rx_requests_done <= ticket) @(rx_requests_done);
  endtask

  // Serve peer PPDUs in order
  initial begin : rx_driver
    forever begin
      rx_request_t request;
      wait (rx_requests_posted != rx_requests_taken);
      request = rx_request_q.pop_front();
      rx_requests_taken++;
      drive_ppdu(request);
      rx_requests_done++;
    end
  end

  // Record one transmitted PSDU
  function automatic void record_psdu();
    string line;
    line = $sformatf(
        "%0d %0d %0d %h %0d %0d %0d ",
        psdus_sent,
        tx_request_cycle,
        tx_preamble_start,
        tx_vector.rate,
        tx_vector.apep_length,
        tx_vector.psdu_length,
        tx_vector.sifs_start
    );
    if (psdu_fd != 0) begin
      $fwrite(psdu_fd, "%s", line);
      foreach (tx_psdu[i]) $fwrite(psdu_fd, "%02h", tx_psdu[i]);
      $fwrite(psdu_fd, "\n");
    end
  endfunction

  // Peer reception of one PSDU from the block
  task automatic peer_receive();
    octets_t response;
    phy_rate_t response_rate_value;
    bit solicit_ba;
    bit solicit_ack;
    bit lose_ack;
    logic [3:0] ba_tid;
    logic [15:0] rx_duration;
    int unsigned pos;
    solicit_ba = 1'b0;
    solicit_ack = 1'b0;
    lose_ack = 1'b0;
    ba_tid = '0;
    rx_duration = '0;
    rx_second = 1'b0;
    if (tx_vector.rate.format == FMT_NON_HT) begin
      if (tx_psdu.size() >= 10) rx_second = (peer_index(get_addr(tx_psdu, 4)) == 1);
      if (tx_psdu.size() >= 10 && peer_index(get_addr(
              tx_psdu, 4
          )) >= 0 && fcs_good(
              tx_psdu, 0, tx_psdu.size()
          )) begin
        rx_duration = get16(tx_psdu, 2);
        case (tx_psdu[0])
          8'hB4: begin
            if (peer_ignore_rts != 0) begin
              peer_ignore_rts--;
              note($sformatf("RTS_IGNORED %0d", psdus_sent - 1));
            end else begin
              response = cts_frame(mac_addr, 16'd0);
            end
          end
          8'h84: begin
            ba_tid = tx_psdu[17][7:4];
            peer_bar(ba_tid, get16(tx_psdu, 18) >> 4);
            note($sformatf("PEER_BAR %0d %0d %0d %0d", psdus_sent - 1, ba_tid,
                           get16(tx_psdu, 18) >> 4, rx_second));
            solicit_ba = 1'b1;
          end
          8'hD4, 8'hC4, 8'h94: ;
          8'h88: begin
            solicit_ack = 1'b1;

            // Score a Normal Ack MPDU of an open session, as its VHT single MPDU would be
            if (tx_psdu.size() >= 26 && tx_psdu[24][6:5] == 2'b00) begin
              logic [3:0] tid;
              logic [11:0] sn;
              tid = tx_psdu[24][3:0];
              sn  = get16(tx_psdu, 22) >> 4;
              if (rx_second ? peer2_session[tid] : peer_session[tid]) begin
                peer_score(tid, sn);
                note($sformatf("PEER_RX %0d 0 %0d %0d %0d", psdus_sent - 1, tid, sn, rx_second));
              end

              // Lose the ACK of each listed TID and SN once
              foreach (lost_ack_keys[k]) begin
                if (lost_ack_keys[k] == 4096 * int'(tid) + int'(sn)) begin
                  lost_ack_keys.delete(k);
                  lose_ack = 1'b1;
                  break;
                end
              end
            end
          end
          default: solicit_ack = 1'b1;
        endcase
        peer_mpdus_good++;
        if (peer_fd != 0)
          $fwrite(peer_fd, "MPDU %0d 0 %0d 1 %h\n", psdus_sent, tx_psdu.size(), tx_psdu[0]);
      end
    end else begin
      pos = 0;
      while (pos + 4 <= tx_psdu.size()) begin
        logic [31:0] word;
        int unsigned length;
        for (int i = 0; i < 4; i++) word[8*i+:8] = tx_psdu[pos+i];
        length = int'(word[15:2]);
        if (word[31:24] != DELIM_SIGNATURE || word[23:16] != crc8(
                word[15:0]
            ) || pos + 4 + length > tx_psdu.size()) begin
          fail($sformatf("bad delimiter %h at octet %0d of PSDU %0d", word, pos, psdus_sent));
          pos += 4;
          continue;
        end
        if (length == 0) begin
          pos += 4;
          continue;
        end
        begin
          bit good;
          logic [3:0] tid;
          logic [11:0] sn;
          good = fcs_good(tx_psdu, pos + 4, length);
          tid  = tx_psdu[pos+4+24][3:0];
          sn   = get16(tx_psdu, pos + 4 + 22) >> 4;
          if (peer_fd != 0) begin
            $fwrite(peer_fd, "MPDU %0d %0d %0d %0d %h %0d %0d\n", psdus_sent, pos + 4, length,
                    good, tx_psdu[pos+4], tid, sn);
          end
          // Lose each listed SN once, as if its FCS were bad
          if (good && tx_psdu[pos+4] == 8'h88) begin
            foreach (peer_drop_sns[k]) begin
              if (peer_drop_sns[k] == int'(sn)) begin
                peer_drop_sns.delete(k);
                good = 1'b0;
                note($sformatf("PEER_DROP %0d %0d", psdus_sent, sn));
                break;
              end
            end
            // Lose the SNs of the second list on every transmission
            foreach (peer_lose_sns[k]) begin
              if (good && peer_lose_sns[k] == int'(sn)) begin
                good = 1'b0;
                note($sformatf("PEER_DROP %0d %0d", psdus_sent, sn));
              end
            end
            // Lose data MPDUs at random
            if (good && peer_loss_percent != 0 && $urandom_range(99) < peer_loss_percent) begin
              good = 1'b0;
              note($sformatf("PEER_DROP %0d %0d", psdus_sent, sn));
            end
          end
          if (good && peer_index(get_addr(tx_psdu, pos + 4 + 4)) >= 0) begin
            rx_second = (peer_index(get_addr(tx_psdu, pos + 4 + 4)) == 1);
            peer_mpdus_good++;
            rx_duration = get16(tx_psdu, pos + 4 + 2);
            if (tx_psdu[pos+4] == 8'h88) begin
              peer_score(tid, sn);
              note($sformatf("PEER_RX %0d %0d %0d %0d %0d", psdus_sent - 1, pos + 4, tid, sn,
                             rx_second));
              if (tx_psdu[pos+4+24][6:5] == 2'b00) begin
                if (word[0]) solicit_ack = 1'b1;
                else solicit_ba = 1'b1;
                ba_tid = tid;

                // Lose the ACK of each listed TID and SN once
                foreach (lost_ack_keys[k]) begin
                  if (word[0] && lost_ack_keys[k] == 4096 * int'(tid) + int'(sn)) begin
                    lost_ack_keys.delete(k);
                    lose_ack = 1'b1;
                    break;
                  end
                end
              end
            end else if (tx_psdu[pos+4] == 8'h84) begin
              ba_tid = tx_psdu[pos+4+17][7:4];
              peer_bar(ba_tid, get16(tx_psdu, pos + 4 + 18) >> 4);
              note($sformatf("PEER_BAR %0d %0d %0d %0d", psdus_sent - 1, ba_tid,
                             get16(tx_psdu, pos + 4 + 18) >> 4, rx_second));
              solicit_ba = 1'b1;
            end else if (word[0]) begin
              // Any other individually addressed VHT single MPDU asks for an ACK
              solicit_ack = 1'b1;
            end
          end else if (!good) begin
            peer_mpdus_bad++;
          end
        end
        pos += 4 + length;
        while (pos % 4 != 0) pos++;
      end
    end

    if (!peer_answers) return;
    if (solicit_ba) begin
      if (rx_second) begin
        response = block_ack_frame(mac_addr, peer2_addr, ba_tid, peer2_win_start[ba_tid],
                                   peer2_bitmap[ba_tid], 16'd0);
      end else begin
        response = block_ack_frame(mac_addr, peer_addr, ba_tid, peer_win_start[ba_tid],
                                   peer_bitmap[ba_tid], 16'd0);
      end
    end else if (solicit_ack) begin
      response = ack_frame(mac_addr, 16'd0);
    end
    if (response.size() == 0) return;
    if (solicit_ba) begin
      note($sformatf("PEER_BA %0d %0d %0d %h %0d", psdus_sent - 1, ba_tid,
                     rx_second ? peer2_win_start[ba_tid] : peer_win_start[ba_tid],
                     rx_second ? peer2_bitmap[ba_tid] : peer_bitmap[ba_tid], rx_second));
    end else if (solicit_ack) begin
      note($sformatf("PEER_ACK %0d %0d", psdus_sent - 1, rx_second));
    end
    if (lose_ack) begin
      note($sformatf("LOST %0d %0d", cycle, psdus_sent - 1));
      return;
    end
    foreach (lost_response_psdus[k]) begin
      if (lost_response_psdus[k] == psdus_sent - 1) begin
        note($sformatf("LOST %0d %0d", cycle, psdus_sent - 1));
        return;
      end
    end
    if ($urandom_range(99) < lost_response_percent) begin
      note($sformatf("LOST %0d", cycle));
      note($sformatf("RESP_LOST %0d", psdus_sent - 1));
      return;
    end
    if ($urandom_range(99) < corrupt_response_percent) response[response.size()-1] ^= 8'h01;
    response_rate_value = nonht_rate(response_rate(tx_vector.rate, peer_basic_rates));
    begin
      longint unsigned response_time;
      response_time = ppdu_cycles(response_rate_value, response.size());
      if (longint'(rx_duration) * CYC_PER_US > SIFS_CYC + response_time) begin
        longint unsigned left;
        left = longint'(rx_duration) * CYC_PER_US - SIFS_CYC - response_time;
        {response[3], response[2]} = 16'((left + CYC_PER_US - 1) / CYC_PER_US);
        repeat (4) void'(response.pop_back());
        append_fcs(response);
      end
    end
    while (cycle < last_txend_cycle + SIFS_CYC - 1) @(posedge clk);
    responses_sent++;
    note($sformatf("RESPONSE %0d %0d %0d", cycle + 1, response.size(), response_rate_value.mcs));
    send_ppdu(response_rate_value, response, 1'b0);
  endtask

  // Transmit side: start handshake, paced data pull, transmit end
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
    tx_state = TX_IDLE;
    for (int t = 0; t < 16; t++) begin
      peer_session[t] = 1'b0;
      peer_win_start[t] = '0;
      peer_bitmap[t] = '0;
      peer2_win_start[t] = '0;
      peer2_bitmap[t] = '0;
      peer2_session[t] = 1'b0;
    end
    forever begin
      bit cca_before;
      @(posedge clk);
      phy_mac_txend <= 1'b0;
      cca_before = cca_seen;
      cca_seen = phy_mac_cca_busy;
      if (!rst_n) begin
        // The first edge in reset samples the random power-up state
        if (mac_phy_txstart_valid && reset_seen) fail("transmit start request during reset");
        reset_seen = 1'b1;
        phy_mac_txstart_ready <= 1'b0;
        phy_mac_tx_ready <= 1'b0;
        tx_state = TX_IDLE;
        tx_active = 1'b0;
        tx_valid_prev = 1'b0;
        continue;
      end

      // Watch the request edge for the response bound and the CCA rule
      if (mac_phy_txstart_valid && !tx_valid_prev) begin
        last_txreq_rise = cycle;
        if (mac_phy_txvector.sifs_start) begin
          last_txstart_latency = cycle - last_rxend_cycle;
          note($sformatf("TXREQ %0d 1 %0d", cycle, last_txstart_latency));
        end else begin
          note($sformatf("TXREQ %0d 0 -1", cycle));

          // A request that rises in the edge CCA rises was registered before the block could
          // see CCA, so two backoffs ended in one slot and the PPDUs collide. A request that
          // rises once CCA has been seen is an error.
          if (phy_mac_cca_busy && !cca_before) begin
            same_slot_starts++;
            last_same_slot_start = cycle;
            note($sformatf("SAMESLOT %0d", cycle));
          end else if (phy_mac_cca_busy) begin
            fail("transmit start requested while CCA is busy");
          end
        end
      end
      tx_valid_prev = mac_phy_txstart_valid && !(mac_phy_txstart_valid && phy_mac_txstart_ready);

      case (tx_state)
        TX_IDLE: begin
          if (mac_phy_txstart_valid && phy_mac_txstart_ready) begin
            tx_vector = mac_phy_txvector;
            tx_request_cycle = last_txreq_rise;
            tx_psdu.delete();
            if (tx_vector.sifs_start) begin
              tx_preamble_start = last_rxend_cycle + SIFS_CYC;
              if (cycle > tx_preamble_start - PHY_LEAD_CYC) begin
                fail($sformatf(
                     "SIFS start taken %0d cycles after receive end, bound %0d",
                     cycle - last_rxend_cycle,
                     RESPONSE_BOUND_CYC
                     ));
                tx_preamble_start = cycle + PHY_LEAD_CYC;
              end
            end else begin
              tx_preamble_start = cycle + 1;
              note_txop_start(tx_preamble_start);
            end
            if (tx_vector.psdu_length == 0) fail("transmit start with a zero PSDU length");
            tx_data_start = tx_preamble_start + preamble_cycles(tx_vector.rate);
            tx_beats_total = (int'(tx_vector.psdu_length) + 7) / 8;
            tx_beats_taken = 0;
            tx_active = 1'b1;
            phy_mac_txstart_ready <= 1'b0;
            tx_state = TX_DATA;
          end else begin
            phy_mac_txstart_ready <= !tx_active && !rx_active;
          end
        end
        TX_DATA: begin
          longint unsigned symbols_due;
          longint unsigned octets_due;
          if (phy_mac_tx_ready) begin
            if (!mac_phy_tx_valid) begin
              if (tx_beats_taken != 0) begin
                underruns++;
                fail($sformatf(
                     "transmit underrun at beat %0d of %0d", tx_beats_taken, tx_beats_total));
              end else if (cycle >= tx_data_start) begin
                underruns++;
                fail("first transmit beat missing when the data field starts");
              end
            end else begin
              for (int i = 0; i < 8; i++) begin
                if (8 * tx_beats_taken + i < tx_vector.psdu_length) begin
                  tx_psdu.push_back(mac_phy_tx_data[8*i+:8]);
                end else if (mac_phy_tx_data[8*i+:8] != 8'h00) begin
                  fail("nonzero octet past the PSDU end");
                end
              end
              tx_beats_taken++;
              if (mac_phy_tx_last != (tx_beats_taken == tx_beats_total)) begin
                fail($sformatf(
                     "TX last %0d on beat %0d of %0d",
                     mac_phy_tx_last,
                     tx_beats_taken,
                     tx_beats_total
                     ));
              end
            end
          end

          // Pull one symbol ahead of the air
          if (cycle + symbol_cycles(tx_vector.rate) < tx_data_start) begin
            symbols_due = 0;
          end else begin
            symbols_due = (cycle + symbol_cycles(tx_vector.rate) - tx_data_start) /
                symbol_cycles(tx_vector.rate) + 1;
          end
          octets_due = (symbols_due * ndbps(tx_vector.rate) + 7) / 8;

          // Pull whole beats of each symbol in one burst when asked
          if (symbol_burst) octets_due = symbols_due * ((ndbps(tx_vector.rate) + 63) / 64) * 8;
          if (tx_beats_taken >= tx_beats_total) begin
            phy_mac_tx_ready <= 1'b0;
            tx_state = TX_TAIL;
          end else begin
            phy_mac_tx_ready <= longint'(tx_beats_taken) * 8 < octets_due;
          end
        end
        TX_TAIL: begin
          if (cycle >= tx_preamble_start + ppdu_cycles(
                  tx_vector.rate, tx_vector.psdu_length
              ) - 1) begin
            phy_mac_txend <= 1'b1;
            last_txend_cycle = cycle + 1;
            note($sformatf("TXEND %0d %0d", cycle + 1, tx_vector.psdu_length));
            record_psdu();
            if (txop_check_due) check_txop_start();
            psdus_sent++;
            tx_active = 1'b0;
            tx_state  = TX_IDLE;
            if (collide_next) begin
              collide_next = 1'b0;
              note($sformatf("COLLISION %0d", cycle + 1));
            end else begin
              fork
                peer_receive();
              join_none
            end
          end
        end
        default: tx_state = TX_IDLE;
      endcase
    end
  end

endmodule
