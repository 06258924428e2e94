// Receive delimiter scan and word alignment

module clm_rx_deagg_scan
  import clm_pkg::*;
  import clm_rx_deagg_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [47:0] cfg_own_addr,
    input logic        cfg_rx_enable,

    input  logic                phy_mac_rxstart,
    input  rxvector_t           phy_mac_rxvector,
    input  logic                phy_mac_rx_valid,
    input  logic         [63:0] phy_mac_rx_data,
    output logic                mac_phy_rx_ready,
    input  logic                phy_mac_rxend,
    input  rxend_error_e        phy_mac_rxend_error,

    output logic                  dag_stg_rsv_valid,
    output logic [MPDU_LEN_W-1:0] dag_stg_rsv_length,
    output logic [MPDU_LEN_W-1:0] dag_stg_ask_length,
    input  logic                  stg_dag_rsv_ok,
    input  logic                  dma_dag_buf_avail,
    output logic                  dag_dma_buf_take,

    input logic                  parse_scan_peer_valid,
    input logic [MPDU_LEN_W-1:0] parse_scan_peer_limit,

    output dag_word_t scan_parse_word,
    output rxvector_t scan_all_rxvector,
    output logic      scan_all_busy,
    output logic      scan_event_bad_delim,
    output logic      scan_event_phy_error
);

  localparam int unsigned UNITS_PER_BEAT = 2;
  localparam int unsigned LOOKAHEAD_UNITS = 5;

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_RECEIVE,
    PHASE_FLUSH,
    PHASE_ABORT,
    PHASE_END
  } phase_e;

  typedef enum logic [1:0] {
    MODE_IDLE,
    MODE_EXPECT,
    MODE_MPDU,
    MODE_RESYNC
  } mode_e;

  // MPDU attributes fixed at its delimiter
  typedef struct packed {
    logic [MPDU_LEN_W-1:0] length;
    logic                  staged;
    logic                  single;
  } mpdu_attr_t;

  logic                              ready_q;
  logic                              start_taken;
  logic                              start_s0_q;
  logic                              beat_s0_q;
  logic                              end_s0_q;
  logic         [              63:0] data_s0_q;
  rxend_error_e                      error_s0_q;
  rxvector_t                         rxvector_q;

  phase_e                            phase_q;
  phase_e                            phase_next;
  mode_e                             mode_q;
  logic         [   UNIT_LEFT_W-1:0] left_q;
  logic                              fresh_q;
  mpdu_attr_t                        attr_q;
  logic         [    PSDU_LEN_W-1:0] rem_q;
  logic                              w0_valid_q;
  logic                              w1_valid_q;
  logic         [              63:0] w0_data_q;
  logic         [              63:0] w1_data_q;

  logic                              shift;
  logic                              scan_fire;
  logic                              new_valid;
  logic         [              63:0] new_data;
  logic         [     UNIT_BITS-1:0] unit            [ LOOKAHEAD_UNITS];

  logic         [UNITS_PER_BEAT-1:0] unit_in_psdu;
  logic         [UNITS_PER_BEAT-1:0] delim_good;
  logic         [UNITS_PER_BEAT-1:0] header_sane;
  logic         [    MPDU_LEN_W-1:0] delim_length    [  UNITS_PER_BEAT];
  logic         [UNITS_PER_BEAT-1:0] delim_eof;

  mode_e                             mode_u          [UNITS_PER_BEAT+1];
  logic         [   UNIT_LEFT_W-1:0] left_u          [UNITS_PER_BEAT+1];
  logic                              fresh_u         [UNITS_PER_BEAT+1];
  logic         [UNITS_PER_BEAT-1:0] unit_data;
  logic         [UNITS_PER_BEAT-1:0] unit_first;
  logic         [UNITS_PER_BEAT-1:0] unit_last;
  logic         [UNITS_PER_BEAT-1:0] unit_start;
  logic         [UNITS_PER_BEAT-1:0] unit_bad;

  logic                              nonht_start;
  logic                              mpdu_start;
  mpdu_attr_t                        start_attr;
  mpdu_attr_t                        beat_attr;
  logic                              space_ok;

  logic                              stage_a_load;
  logic                              a_valid_q;
  logic         [UNITS_PER_BEAT-1:0] a_mask_q;
  logic         [              63:0] a_data_q;
  logic                              a_first_q;
  logic                              a_last_q;
  mpdu_attr_t                        a_attr_q;
  logic                              a_abort_q;
  logic                              a_end_q;
  rxend_error_e                      a_error_q;

  logic                              held_q;
  logic                              held_first_q;
  logic         [     UNIT_BITS-1:0] held_data_q;
  dag_word_t                         tail_q;
  logic                              held_next;
  logic                              held_first_next;
  logic         [     UNIT_BITS-1:0] held_data_next;
  dag_word_t                         tail_next;
  dag_word_t                         input_word;
  dag_word_t                         input_extra;
  dag_word_t                         emit_word;
  dag_word_t                         word_q;
  logic         [  BYTE_COUNT_W-1:0] last_bytes;
  logic         [     UNIT_BITS-1:0] x0;
  logic         [     UNIT_BITS-1:0] x1;
  logic         [               1:0] unit_count;

  logic                              rsv_valid_q;
  logic         [    MPDU_LEN_W-1:0] rsv_length_q;
  logic                              bad_delim_q;
  logic                              phy_error_q;
  logic         [    MPDU_LEN_W-1:0] peer_limit_q;

  // Hold ready high once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign mac_phy_rx_ready = ready_q;

  // Take a PPDU only when the receiver is enabled at its start. Its beats and
  // end find the scan idle otherwise, so the PPDU is passed over whole, and a
  // change of the enable during a PPDU acts from the next one.
  assign start_taken = phy_mac_rxstart && ready_q && cfg_rx_enable;

  // Register the PHY inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_s0_q <= 1'b0;
      beat_s0_q  <= 1'b0;
      end_s0_q   <= 1'b0;
    end else begin
      start_s0_q <= start_taken;
      beat_s0_q  <= phy_mac_rx_valid && ready_q;
      end_s0_q   <= phy_mac_rxend && ready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (phy_mac_rx_valid) begin
      data_s0_q <= phy_mac_rx_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_s0_q <= RXEND_OK;
      rxvector_q <= '0;
    end else begin
      if (phy_mac_rxend) begin
        error_s0_q <= phy_mac_rxend_error;
      end
      if (start_taken) begin
        rxvector_q <= phy_mac_rxvector;
      end
    end
  end

  assign scan_all_rxvector = rxvector_q;

  // Step the PPDU phase
  always_comb begin
    phase_next = phase_q;
    case (phase_q)
      PHASE_IDLE: begin
        if (start_s0_q) begin
          phase_next = PHASE_RECEIVE;
        end
      end
      PHASE_RECEIVE: begin
        if (end_s0_q) begin
          phase_next = PHASE_FLUSH;
        end
      end
      PHASE_FLUSH: begin
        if (!w1_valid_q) begin
          phase_next = PHASE_ABORT;
        end
      end
      PHASE_ABORT: phase_next = PHASE_END;
      default: phase_next = PHASE_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
    end else begin
      phase_q <= phase_next;
    end
  end

  assign scan_all_busy = (phase_q != PHASE_IDLE) || a_end_q || tail_q.ppdu_end || word_q.ppdu_end;

  // Shift the lookahead window, with empty beats while flushing. A beat is
  // scanned two beats late so that the header behind any candidate is present.
  assign shift = ((phase_q == PHASE_RECEIVE) && beat_s0_q) ||
                 ((phase_q == PHASE_FLUSH) && (w0_valid_q || w1_valid_q));
  assign new_valid = (phase_q == PHASE_RECEIVE) && beat_s0_q;
  assign new_data = new_valid ? data_s0_q : '0;
  assign scan_fire = shift && w0_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w0_valid_q <= 1'b0;
      w1_valid_q <= 1'b0;
    end else begin
      if (start_s0_q && (phase_q == PHASE_IDLE)) begin
        w0_valid_q <= 1'b0;
        w1_valid_q <= 1'b0;
      end else if (shift) begin
        w0_valid_q <= w1_valid_q;
        w1_valid_q <= new_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      w0_data_q <= w1_data_q;
      w1_data_q <= new_data;
    end
  end

  assign unit[0] = w0_data_q[31:0];
  assign unit[1] = w0_data_q[63:32];
  assign unit[2] = w1_data_q[31:0];
  assign unit[3] = w1_data_q[63:32];
  assign unit[4] = new_data[31:0];

  // Check both delimiter candidates of the beat
  for (genvar k = 0; k < UNITS_PER_BEAT; k++) begin : g_candidate
    logic [ 7:0] crc_octet;
    logic [15:0] frame_control;
    logic [47:0] receiver;
    logic        aggregable;

    clm_crc8_delim u_crc8 (
        .delim_bits(unit[k][15:0]),
        .crc_octet (crc_octet)
    );

    assign delim_eof[k] = unit[k][0];
    assign delim_length[k] = unit[k][15:2];
    assign unit_in_psdu[k] = (rem_q >= PSDU_LEN_W'(4 * (k + 1)));
    assign delim_good[k] = (crc_octet == unit[k][23:16]) &&
                           (unit[k][31:24] == DELIM_SIGNATURE) &&
                           (delim_length[k] <= peer_limit_q) &&
                           (PSDU_LEN_W'(delim_length[k]) + PSDU_LEN_W'(4 * (k + 1)) <= rem_q) &&
                           unit_in_psdu[k];

    // Check the header behind a resync candidate
    assign frame_control = unit[k+1][15:0];
    assign receiver = {unit[k+3][15:0], unit[k+2]};
    assign aggregable = (frame_control[3:2] == FC_TYPE_DATA) ||
                        (frame_control[3:2] == FC_TYPE_MGMT) ||
                        ((frame_control[3:2] == FC_TYPE_CTRL) &&
                         ((frame_control[7:4] == SUBTYPE_BAR) ||
                          (frame_control[7:4] == SUBTYPE_BA)));
    assign header_sane[k] = (frame_control[1:0] == 2'b00) && aggregable &&
                            ((receiver == cfg_own_addr) || receiver[0]);
  end

  // Walk the two units of the beat in order
  always_comb begin
    mode_u[0]  = mode_q;
    left_u[0]  = left_q;
    fresh_u[0] = fresh_q;
    unit_data  = '0;
    unit_first = '0;
    unit_last  = '0;
    unit_start = '0;
    unit_bad   = '0;
    for (int k = 0; k < UNITS_PER_BEAT; k++) begin
      mode_u[k+1]  = mode_u[k];
      left_u[k+1]  = left_u[k];
      fresh_u[k+1] = fresh_u[k];
      case (mode_u[k])
        MODE_MPDU: begin
          unit_data[k]  = 1'b1;
          unit_first[k] = fresh_u[k];
          fresh_u[k+1]  = 1'b0;
          left_u[k+1]   = left_u[k] - 1'b1;
          if (left_u[k] == UNIT_LEFT_W'(1)) begin
            unit_last[k] = 1'b1;
            mode_u[k+1]  = MODE_EXPECT;
          end
        end
        MODE_EXPECT: begin
          if (unit_in_psdu[k]) begin
            if (!delim_good[k]) begin
              unit_bad[k] = 1'b1;
              mode_u[k+1] = MODE_RESYNC;
            end else if (delim_length[k] != '0) begin
              unit_start[k] = 1'b1;
            end
          end
        end
        MODE_RESYNC: begin
          // Pass over zero-length delimiters, which EOF padding after a bad one looks like
          if (unit_in_psdu[k] && delim_good[k] && header_sane[k] &&
              (delim_length[k] != '0)) begin
            unit_start[k] = 1'b1;
          end
        end
        default: begin
        end
      endcase
      if (unit_start[k]) begin
        mode_u[k+1]  = MODE_MPDU;
        fresh_u[k+1] = 1'b1;
        left_u[k+1]  = UNIT_LEFT_W'((delim_length[k] + MPDU_LEN_W'(3)) >> 2);
      end
    end
  end

  // Start the single MPDU of a non-HT PPDU at receive start
  assign nonht_start = (phase_q == PHASE_IDLE) && start_s0_q &&
                       (rxvector_q.rate.format == FMT_NON_HT) &&
                       (rxvector_q.psdu_length != '0) &&
                       (rxvector_q.psdu_length <= PSDU_LEN_W'(MPDU_MAX_11454));

  // Reserve staging and a host buffer at each delimiter
  assign mpdu_start = nonht_start || (scan_fire && (unit_start != '0));
  assign space_ok = stg_dag_rsv_ok && dma_dag_buf_avail;

  always_comb begin
    start_attr.staged = space_ok;
    if (nonht_start) begin
      start_attr.length = MPDU_LEN_W'(rxvector_q.psdu_length);
      start_attr.single = 1'b1;
    end else if (unit_start[0]) begin
      start_attr.length = delim_length[0];
      start_attr.single = delim_eof[0];
    end else begin
      start_attr.length = delim_length[1];
      start_attr.single = delim_eof[1];
    end
  end

  assign beat_attr = unit_start[0] ? start_attr : attr_q;

  // Ask staging for room for this delimiter's own length
  assign dag_stg_ask_length = start_attr.length;

  // Track the MPDU state across beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q  <= MODE_IDLE;
      left_q  <= '0;
      fresh_q <= 1'b0;
      rem_q   <= '0;
      attr_q  <= '0;
    end else begin
      if ((phase_q == PHASE_IDLE) && start_s0_q) begin
        mode_q <= nonht_start ? MODE_MPDU :
                  (rxvector_q.rate.format == FMT_NON_HT) ? MODE_IDLE : MODE_EXPECT;
        left_q <= UNIT_LEFT_W'((rxvector_q.psdu_length + PSDU_LEN_W'(3)) >> 2);
        fresh_q <= 1'b1;
        rem_q <= rxvector_q.psdu_length;
      end else if (phase_q == PHASE_END) begin
        mode_q <= MODE_IDLE;
      end else if (scan_fire) begin
        mode_q  <= mode_u[UNITS_PER_BEAT];
        left_q  <= left_u[UNITS_PER_BEAT];
        fresh_q <= fresh_u[UNITS_PER_BEAT];
        rem_q   <= (rem_q > PSDU_LEN_W'(8)) ? rem_q - PSDU_LEN_W'(8) : '0;
      end
      if (mpdu_start) begin
        attr_q <= start_attr;
      end
    end
  end

  // Use the largest MPDU of the peer once a good MPDU has named it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_limit_q <= MPDU_LEN_W'(MPDU_MAX_11454);
    end else begin
      if ((phase_q == PHASE_IDLE) && start_s0_q) begin
        peer_limit_q <= MPDU_LEN_W'(MPDU_MAX_11454);
      end else if (parse_scan_peer_valid && (phase_q != PHASE_IDLE)) begin
        peer_limit_q <= parse_scan_peer_limit;
      end
    end
  end

  // Register reservations and scan events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_valid_q <= 1'b0;
      bad_delim_q <= 1'b0;
      phy_error_q <= 1'b0;
    end else begin
      rsv_valid_q <= mpdu_start && space_ok;
      bad_delim_q <= scan_fire && (unit_bad != '0);
      phy_error_q <= (phase_q == PHASE_END) && (error_s0_q != RXEND_OK);
    end
  end

  always_ff @(posedge clk) begin
    if (mpdu_start) begin
      rsv_length_q <= start_attr.length;
    end
  end

  assign dag_stg_rsv_valid = rsv_valid_q;
  assign dag_stg_rsv_length = rsv_length_q;
  assign dag_dma_buf_take = rsv_valid_q;
  assign scan_event_bad_delim = bad_delim_q;
  assign scan_event_phy_error = phy_error_q;

  // Register the MPDU units of the beat
  assign stage_a_load = scan_fire || (phase_q == PHASE_ABORT) || (phase_q == PHASE_END);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      a_mask_q  <= '0;
      a_abort_q <= 1'b0;
      a_end_q   <= 1'b0;
    end else begin
      a_valid_q <= scan_fire && (unit_data != '0);
      a_mask_q  <= scan_fire ? unit_data : '0;
      a_abort_q <= (phase_q == PHASE_ABORT) && (mode_q == MODE_MPDU);
      a_end_q   <= (phase_q == PHASE_END);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_a_load) begin
      a_data_q  <= w0_data_q;
      a_first_q <= (unit_first != '0);
      a_last_q  <= (unit_last != '0);
      a_attr_q  <= scan_fire ? beat_attr : attr_q;
      a_error_q <= error_s0_q;
    end
  end

  // Pick the units of the beat in order
  always_comb begin
    unit_count = 2'd0;
    x0 = a_data_q[31:0];
    x1 = a_data_q[63:32];
    case (a_mask_q)
      2'b01:   unit_count = 2'd1;
      2'b10: begin
        unit_count = 2'd1;
        x0 = a_data_q[63:32];
      end
      2'b11:   unit_count = 2'd2;
      default: unit_count = 2'd0;
    endcase
  end

  assign last_bytes = (a_attr_q.length[1:0] == 2'd0) ? BYTE_COUNT_W'(4) :
                      BYTE_COUNT_W'(a_attr_q.length[1:0]);

  // Pack units into aligned words
  always_comb begin
    held_next = held_q;
    held_first_next = held_first_q;
    held_data_next = held_data_q;
    input_extra = '0;
    input_word = '0;
    input_word.staged = a_attr_q.staged;
    input_word.single = a_attr_q.single;
    input_word.length = a_attr_q.length;
    input_word.error = a_error_q;
    if (a_end_q) begin
      input_word.ppdu_end = 1'b1;
    end else if (a_abort_q) begin
      input_word.valid = 1'b1;
      input_word.last = 1'b1;
      input_word.cut = 1'b1;
      input_word.first = held_q && held_first_q;
      input_word.bytes = BYTE_COUNT_W'(4);
      input_word.data = {32'h0, held_data_q};
      held_next = 1'b0;
    end else if (a_valid_q) begin
      input_word.valid = 1'b1;
      if (held_q) begin
        input_word.first = held_first_q;
        input_word.data = {x0, held_data_q};
        input_word.last = a_last_q && (unit_count == 2'd1);
        input_word.bytes = input_word.last ? BYTE_COUNT_W'(4) + last_bytes : BYTE_COUNT_W'(8);
        held_next = 1'b0;
        if (unit_count == 2'd2) begin
          if (a_last_q) begin
            input_extra = input_word;
            input_extra.first = 1'b0;
            input_extra.last = 1'b1;
            input_extra.bytes = last_bytes;
            input_extra.data = {32'h0, x1};
          end else begin
            held_next = 1'b1;
            held_first_next = 1'b0;
            held_data_next = x1;
          end
        end
      end else if (unit_count == 2'd2) begin
        input_word.first = a_first_q;
        input_word.data  = {x1, x0};
        input_word.last  = a_last_q;
        input_word.bytes = a_last_q ? BYTE_COUNT_W'(4) + last_bytes : BYTE_COUNT_W'(8);
      end else if (a_last_q) begin
        input_word.first = a_first_q;
        input_word.data  = {32'h0, x0};
        input_word.last  = 1'b1;
        input_word.bytes = last_bytes;
      end else begin
        input_word.valid = 1'b0;
        held_next = 1'b1;
        held_first_next = a_first_q;
        held_data_next = x0;
      end
    end
  end

  // Send a waiting word first and let the new one wait a cycle
  always_comb begin
    if (tail_q.valid || tail_q.ppdu_end) begin
      emit_word = tail_q;
      tail_next = input_word;
    end else begin
      emit_word = input_word;
      tail_next = input_extra;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      tail_q <= '0;
      word_q <= '0;
    end else begin
      held_q <= held_next;
      tail_q <= tail_next;
      word_q <= emit_word;
    end
  end

  always_ff @(posedge clk) begin
    if (held_next) begin
      held_first_q <= held_first_next;
      held_data_q  <= held_data_next;
    end
  end

  assign scan_parse_word = word_q;

endmodule
