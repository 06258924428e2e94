// Delimiter scan proof properties in simulation

module clm_rx_deagg_scan_prf_chk
  import clm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       ppdu_start,
    input rxvector_t                  rxvector,
    input logic                       parse_scan_peer_valid,
    input logic      [MPDU_LEN_W-1:0] parse_scan_peer_limit,
    input logic                       ppdu_open,
    input logic                       scan_fire,
    input logic      [          63:0] beat_data,
    input logic      [           1:0] unit_start,
    input logic      [           1:0] unit_data,
    input logic                       nonht_start,
    input logic                       dag_stg_rsv_valid
);

  localparam int unsigned UNITS = 2;
  localparam int unsigned LEFT_W = 16;
  localparam logic [7:0] SIGNATURE = 8'h4E;

  logic [PSDU_LEN_W-1:0] rem_q;
  logic [MPDU_LEN_W-1:0] limit_q;
  logic [    LEFT_W-1:0] left_q;
  logic                  good_start_q;
  logic [    LEFT_W-1:0] left_u       [UNITS+1];
  logic [     UNITS-1:0] good;
  logic [     UNITS-1:0] nonzero;
  logic [     UNITS-1:0] start_good;
  logic [     UNITS-1:0] data_inside;
  logic                  own_nonht;

  // Compute the delimiter CRC-8 bit by bit, B0 first, then invert with c7 first
  function automatic logic [7:0] delimiter_crc(input logic [15:0] bits);
    logic [7:0] crc;
    logic       feedback;
    crc = 8'hFF;
    for (int i = 0; i < 16; i++) begin
      feedback = crc[7] ^ bits[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) begin
        crc = crc ^ 8'h07;
      end
    end
    for (int i = 0; i < 8; i++) begin
      delimiter_crc[i] = ~crc[7-i];
    end
  endfunction

  // Judge each delimiter of the beat on its own
  for (genvar k = 0; k < UNITS; k++) begin : g_unit
    logic [31:0] unit;
    logic [MPDU_LEN_W-1:0] length;
    assign unit = beat_data[32*k+:32];
    assign length = unit[15:2];
    assign good[k] = (delimiter_crc(
        unit[15:0]
    ) == unit[23:16]) && (unit[31:24] == SIGNATURE) && (length <= limit_q) &&
        ({9'd0, length} + PSDU_LEN_W'(4 * (k + 1)) <= rem_q);
    assign nonzero[k] = (length != '0);
  end

  assign own_nonht = ppdu_start && (rxvector.rate.format == FMT_NON_HT) &&
                     (rxvector.psdu_length != '0) &&
                     (rxvector.psdu_length <= PSDU_LEN_W'(MPDU_MAX_11454));

  // Count the units each MPDU may carry from its own delimiter
  always_comb begin
    left_u[0]   = left_q;
    start_good  = '0;
    data_inside = '0;
    for (int k = 0; k < UNITS; k++) begin
      left_u[k+1] = left_u[k];
      if (scan_fire && unit_data[k]) begin
        data_inside[k] = (left_u[k] != '0);
        left_u[k+1] = left_u[k] - 1'b1;
      end
      if (scan_fire && unit_start[k]) begin
        start_good[k] = good[k];
        left_u[k+1]   = (LEFT_W'(beat_data[32*k+2+:MPDU_LEN_W]) + LEFT_W'(3)) >> 2;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_q <= '0;
      limit_q <= MPDU_LEN_W'(MPDU_MAX_11454);
      left_q <= '0;
      good_start_q <= 1'b0;
    end else begin
      if (ppdu_start) begin
        rem_q   <= rxvector.psdu_length;
        limit_q <= MPDU_LEN_W'(MPDU_MAX_11454);
        left_q  <= own_nonht ? LEFT_W'((rxvector.psdu_length + PSDU_LEN_W'(3)) >> 2) : '0;
      end else begin
        if (scan_fire) begin
          rem_q  <= (rem_q > PSDU_LEN_W'(8)) ? rem_q - PSDU_LEN_W'(8) : '0;
          left_q <= left_u[UNITS];
        end
        if (parse_scan_peer_valid && ppdu_open) begin
          limit_q <= parse_scan_peer_limit;
        end
      end
      good_start_q <= own_nonht || (start_good != '0);
    end
  end

  // MPDUs start only at good delimiters
  a_start_at_good_delimiter :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_fire |-> ((unit_start & ~start_good) == '0));

  a_start_with_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_fire |-> ((unit_start & ~nonzero) == '0));

  a_nonht_start_legal :
  assert property (@(posedge clk) disable iff (!rst_n) nonht_start == own_nonht);

  a_reserve_after_good_start :
  assert property (@(posedge clk) disable iff (!rst_n) dag_stg_rsv_valid |-> good_start_q);

  // An MPDU carries only the units its delimiter gives it
  a_data_inside_mpdu :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_fire |-> ((unit_data & ~data_inside) == '0));

  c_resync_good_start :
  cover property (@(posedge clk) disable iff (!rst_n) scan_fire && (start_good != '0));

endmodule

bind clm_rx_deagg_scan clm_rx_deagg_scan_prf_chk u_prf_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ppdu_start           ((phase_q == PHASE_IDLE) && start_s0_q),
    .rxvector             (rxvector_q),
    .parse_scan_peer_valid(parse_scan_peer_valid),
    .parse_scan_peer_limit(parse_scan_peer_limit),
    .ppdu_open            (phase_q != PHASE_IDLE),
    .scan_fire            (scan_fire),
    .beat_data            (w0_data_q),
    .unit_start           (unit_start),
    .unit_data            (unit_data),
    .nonht_start          (nonht_start),
    .dag_stg_rsv_valid    (dag_stg_rsv_valid)
);
