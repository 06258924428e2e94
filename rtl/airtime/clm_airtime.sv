// Air-time unit

module clm_airtime
  import clm_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Response generator, highest priority
    input  logic    rsp_at_req_valid,
    input  at_req_t rsp_at_req,
    output logic    at_rsp_req_ready,
    output logic    at_rsp_rsp_valid,
    output at_rsp_t at_rsp_rsp,
    output logic    at_rsp_rsp_error,

    // Channel access
    input  logic    ca_at_req_valid,
    input  at_req_t ca_at_req,
    output logic    at_ca_req_ready,
    output logic    at_ca_rsp_valid,
    output at_rsp_t at_ca_rsp,
    output logic    at_ca_rsp_error,

    // Transmit aggregator, lowest priority
    input  logic    agg_at_req_valid,
    input  at_req_t agg_at_req,
    output logic    at_agg_req_ready,
    output logic    at_agg_rsp_valid,
    output at_rsp_t at_agg_rsp,
    output logic    at_agg_rsp_error
);

  localparam int unsigned NDBPS_W = 14;
  localparam int unsigned PREAMBLE_W = 15;
  localparam int unsigned NSYM_W = 16;
  localparam int unsigned DIVIDEND_W = PSDU_LEN_W + 4;
  localparam int unsigned SYM_CYC_W = NSYM_W + 12;
  localparam int unsigned FILL_W = NSYM_W + NDBPS_W;
  localparam int unsigned SPAN_W = CYC_W + 1;
  localparam int unsigned ROUND_W = SPAN_W - 5;
  localparam int unsigned CLIENT_W = 2;
  localparam int unsigned SERVICE_BITS = 16;
  localparam int unsigned NONHT_PSDU_MAX = 4095;
  localparam int unsigned DURATION_MAX = 32767;

  // Reciprocal of 5 for ceil(x / 320) = floor(floor((x + 319) / 64) / 5).
  // With a 22-bit shift the product is exact for every operand below 2^22.
  localparam int unsigned RECIP5_SHIFT = 22;
  localparam logic [RECIP5_SHIFT-2:0] RECIP5 = 21'd838861;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    at_op_e              op;
    logic [AT_TAG_W-1:0] tag;
    logic                rate_error;
  } route_t;

  typedef struct packed {
    route_t                route;
    logic                  fit_none;
    logic                  nonht;
    logic [PSDU_LEN_W-1:0] length;
    logic [CYC_W-1:0]      cycles;
  } late_t;

  typedef struct packed {
    late_t                 late;
    logic [5:0]            tail_bits;
    logic [PREAMBLE_W-1:0] preamble_cycles;
  } mid_t;

  typedef struct packed {
    mid_t               mid;
    logic               short_symbol;
    logic [NDBPS_W-1:0] ndbps;
  } side_t;

  // -------------------------------------------------------------------
  // Arbitration
  // -------------------------------------------------------------------

  logic                   accept_enable_q;
  logic                   rsp_take;
  logic                   ca_take;
  logic                   agg_take;
  logic                   valid_s0;
  at_req_t                req_s0;
  logic    [CLIENT_W-1:0] client_s0;

  // Open the ports one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_enable_q <= 1'b0;
    end else begin
      accept_enable_q <= 1'b1;
    end
  end

  assign at_rsp_req_ready = accept_enable_q;
  assign at_ca_req_ready = accept_enable_q && !rsp_at_req_valid;
  assign at_agg_req_ready = accept_enable_q && !rsp_at_req_valid && !ca_at_req_valid;

  assign rsp_take = rsp_at_req_valid && at_rsp_req_ready;
  assign ca_take = ca_at_req_valid && at_ca_req_ready;
  assign agg_take = agg_at_req_valid && at_agg_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= rsp_take || ca_take || agg_take;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take) begin
      req_s0 <= rsp_at_req;
      client_s0 <= CLIENT_W'(AT_CLIENT_RESP);
    end else if (ca_take) begin
      req_s0 <= ca_at_req;
      client_s0 <= CLIENT_W'(AT_CLIENT_CHAN);
    end else if (agg_take) begin
      req_s0 <= agg_at_req;
      client_s0 <= CLIENT_W'(AT_CLIENT_AGG);
    end
  end

  // -------------------------------------------------------------------
  // Rate lookup
  // -------------------------------------------------------------------

  logic  [   NDBPS_W-1:0] rate_ndbps;
  logic  [           5:0] rate_tail_bits;
  logic  [PREAMBLE_W-1:0] rate_preamble_cycles;
  logic                   rate_short_symbol;
  logic                   rate_error;
  logic                   valid_s1;
  side_t                  side_s1;

  clm_airtime_rate #(
      .SMALL_BUILD(SMALL_BUILD),
      .NDBPS_W(NDBPS_W),
      .PREAMBLE_W(PREAMBLE_W)
  ) u_rate (
      .top_rate_rate(req_s0.rate),
      .rate_top_ndbps(rate_ndbps),
      .rate_top_tail_bits(rate_tail_bits),
      .rate_top_preamble_cycles(rate_preamble_cycles),
      .rate_top_short_symbol(rate_short_symbol),
      .rate_top_error(rate_error)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      side_s1.mid.late.route.client <= client_s0;
      side_s1.mid.late.route.op <= req_s0.op;
      side_s1.mid.late.route.tag <= req_s0.tag;
      side_s1.mid.late.route.rate_error <= rate_error;
      side_s1.mid.late.fit_none <= 1'b0;
      side_s1.mid.late.nonht <= (req_s0.rate.format != FMT_VHT);
      side_s1.short_symbol <= rate_short_symbol;
      side_s1.ndbps <= rate_ndbps;
      side_s1.mid.tail_bits <= rate_tail_bits;
      side_s1.mid.preamble_cycles <= rate_preamble_cycles;
      side_s1.mid.late.length <= req_s0.length;
      side_s1.mid.late.cycles <= req_s0.cycles;
    end
  end

  // -------------------------------------------------------------------
  // Dividend and divisor
  // -------------------------------------------------------------------

  logic  [DIVIDEND_W-1:0] dividend;
  logic  [   NDBPS_W-1:0] divisor;
  logic  [       CYC_W:0] budget_left;
  side_t                  side_div;

  // Divide the data bits by N_DBPS, or the budget after the preamble by
  // the symbol time
  always_comb begin
    side_div = side_s1;
    budget_left = {1'b0, side_s1.mid.late.cycles} - (CYC_W + 1)'(side_s1.mid.preamble_cycles);
    if (side_s1.mid.late.route.op == AT_OP_FIT) begin
      dividend = DIVIDEND_W'(budget_left[CYC_W-1:0]);
      divisor = side_s1.short_symbol ? NDBPS_W'(SYM_SGI_CYC) : NDBPS_W'(SYM_LGI_CYC);
      side_div.mid.late.fit_none = budget_left[CYC_W];
    end else begin
      dividend = {side_s1.mid.late.length, 3'b000} + DIVIDEND_W'(SERVICE_BITS) + DIVIDEND_W'(side_s1.mid.tail_bits);
      divisor = side_s1.ndbps;
    end
  end

  logic               valid_d;
  logic  [NSYM_W-1:0] quotient_d;
  logic               remainder_nonzero_d;
  logic               overflow_d;
  side_t              side_d;

  clm_airtime_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W(NDBPS_W),
      .QUOTIENT_W(NSYM_W),
      .BITS_PER_STAGE(2),
      .SIDE_W($bits(side_t))
  ) u_div (
      .clk(clk),
      .rst_n(rst_n),
      .top_div_valid(valid_s1),
      .top_div_dividend(dividend),
      .top_div_divisor(divisor),
      .top_div_side(side_div),
      .div_top_valid(valid_d),
      .div_top_quotient(quotient_d),
      .div_top_remainder_nonzero(remainder_nonzero_d),
      .div_top_overflow(overflow_d),
      .div_top_side(side_d)
  );

  // -------------------------------------------------------------------
  // Symbol count
  // -------------------------------------------------------------------

  logic               valid_p1;
  side_t              side_p1;
  logic  [NSYM_W-1:0] nsym_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= valid_d;
    end
  end

  // Round up for a length, down for a budget, and saturate
  always_ff @(posedge clk) begin
    if (valid_d) begin
      side_p1 <= side_d;
      if (side_d.mid.late.route.op == AT_OP_FIT) begin
        nsym_p1 <= quotient_d;
      end else if (overflow_d || (remainder_nonzero_d && (&quotient_d))) begin
        nsym_p1 <= '1;
      end else begin
        nsym_p1 <= quotient_d + NSYM_W'(remainder_nonzero_d);
      end
    end
  end

  // -------------------------------------------------------------------
  // Symbol time and data bits
  // -------------------------------------------------------------------

  logic                 valid_p2;
  mid_t                 mid_p2;
  logic [   NSYM_W-1:0] nsym_p2;
  logic [SYM_CYC_W-1:0] symbol_cycles_p2;
  logic [   FILL_W-1:0] fill_bits_p2;
  logic [SYM_CYC_W-1:0] nsym_wide;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2 <= 1'b0;
    end else begin
      valid_p2 <= valid_p1;
    end
  end

  assign nsym_wide = SYM_CYC_W'(nsym_p1);

  // Multiply by 1,152 as 9 << 7, or by 1,280 as 5 << 8
  always_ff @(posedge clk) begin
    if (valid_p1) begin
      mid_p2  <= side_p1.mid;
      nsym_p2 <= nsym_p1;
      if (side_p1.short_symbol) begin
        symbol_cycles_p2 <= (nsym_wide + (nsym_wide << 3)) << 7;
      end else begin
        symbol_cycles_p2 <= (nsym_wide + (nsym_wide << 2)) << 8;
      end
      fill_bits_p2 <= nsym_p1 * side_p1.ndbps;
    end
  end

  // -------------------------------------------------------------------
  // PPDU time and padded length
  // -------------------------------------------------------------------

  logic                valid_p3;
  late_t               late_p3;
  logic  [ NSYM_W-1:0] nsym_p3;
  logic  [  CYC_W-1:0] ppdu_cycles_p3;
  logic  [ FILL_W-4:0] fill_octets_p3;
  logic  [SYM_CYC_W:0] ppdu_sum;
  logic  [   FILL_W:0] data_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p3 <= 1'b0;
    end else begin
      valid_p3 <= valid_p2;
    end
  end

  assign ppdu_sum = {1'b0, symbol_cycles_p2} + (SYM_CYC_W + 1)'(mid_p2.preamble_cycles);
  assign data_bits = {1'b0, fill_bits_p2} - (FILL_W + 1)'(SERVICE_BITS) - (FILL_W + 1)'(mid_p2.tail_bits);

  // Saturate the PPDU time and clamp the fill at zero
  always_ff @(posedge clk) begin
    if (valid_p2) begin
      late_p3 <= mid_p2.late;
      nsym_p3 <= nsym_p2;
      if (ppdu_sum[SYM_CYC_W:CYC_W] != '0) begin
        ppdu_cycles_p3 <= '1;
      end else begin
        ppdu_cycles_p3 <= ppdu_sum[CYC_W-1:0];
      end
      if (data_bits[FILL_W]) begin
        fill_octets_p3 <= '0;
      end else begin
        fill_octets_p3 <= data_bits[FILL_W-1:3];
      end
    end
  end

  // -------------------------------------------------------------------
  // Duration span and length limits
  // -------------------------------------------------------------------

  logic                    valid_p4;
  route_t                  route_p4;
  logic   [    NSYM_W-1:0] nsym_p4;
  logic   [     CYC_W-1:0] ppdu_cycles_p4;
  logic   [PSDU_LEN_W-1:0] padded_p4;
  logic   [PSDU_LEN_W-1:0] fit_p4;
  logic   [    SPAN_W-1:0] span_p4;
  logic   [    SPAN_W-1:0] span_add;
  logic   [      SPAN_W:0] span_sub;
  logic   [    FILL_W-4:0] fit_cap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p4 <= 1'b0;
    end else begin
      valid_p4 <= valid_p3;
    end
  end

  assign span_add = SPAN_W'(late_p3.cycles) + SPAN_W'(ppdu_cycles_p3);
  assign span_sub = (SPAN_W + 1)'(late_p3.cycles) - (SPAN_W + 1)'(ppdu_cycles_p3);
  assign fit_cap  = late_p3.nonht ? (FILL_W - 3)'(NONHT_PSDU_MAX) : (FILL_W - 3)'(PSDU_MAX);

  always_ff @(posedge clk) begin
    if (valid_p3) begin
      route_p4 <= late_p3.route;
      nsym_p4 <= nsym_p3;
      ppdu_cycles_p4 <= ppdu_cycles_p3;

      // Pad a VHT PSDU to its last symbol
      if (late_p3.nonht) begin
        padded_p4 <= late_p3.length;
      end else if (fill_octets_p3[FILL_W-4:PSDU_LEN_W] != '0) begin
        padded_p4 <= '1;
      end else begin
        padded_p4 <= fill_octets_p3[PSDU_LEN_W-1:0];
      end

      // Limit the fitting PSDU to the format's maximum
      if (late_p3.fit_none) begin
        fit_p4 <= '0;
      end else if (fill_octets_p3 > fit_cap) begin
        fit_p4 <= PSDU_LEN_W'(fit_cap);
      end else begin
        fit_p4 <= fill_octets_p3[PSDU_LEN_W-1:0];
      end

      // Add or subtract the PPDU time, never below zero
      if (late_p3.route.op == AT_OP_DUR_SUB) begin
        span_p4 <= span_sub[SPAN_W] ? '0 : span_sub[SPAN_W-1:0];
      end else begin
        span_p4 <= span_add;
      end
    end
  end

  // -------------------------------------------------------------------
  // Duration in microseconds
  // -------------------------------------------------------------------

  logic                    valid_p5;
  route_t                  route_p5;
  logic   [    NSYM_W-1:0] nsym_p5;
  logic   [     CYC_W-1:0] ppdu_cycles_p5;
  logic   [PSDU_LEN_W-1:0] padded_p5;
  logic   [PSDU_LEN_W-1:0] fit_p5;
  logic   [   ROUND_W-1:0] sixty_fourths_p5;
  logic   [   ROUND_W-1:0] sixty_fourths;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p5 <= 1'b0;
    end else begin
      valid_p5 <= valid_p4;
    end
  end

  assign sixty_fourths = ROUND_W'(({1'b0, span_p4} + (SPAN_W + 1)'(CYC_PER_US - 1)) >> 6);

  always_ff @(posedge clk) begin
    if (valid_p4) begin
      route_p5 <= route_p4;
      nsym_p5 <= nsym_p4;
      ppdu_cycles_p5 <= ppdu_cycles_p4;
      padded_p5 <= padded_p4;
      fit_p5 <= fit_p4;
      sixty_fourths_p5 <= sixty_fourths;
    end
  end

  // -------------------------------------------------------------------
  // Results
  // -------------------------------------------------------------------

  logic    [ROUND_W+RECIP5_SHIFT-2:0] duration_product;
  logic    [             ROUND_W-1:0] duration_full;
  logic    [                US_W-1:0] duration_us;
  logic    [          AT_CLIENTS-1:0] out_valid_q;
  logic                               out_error_q;
  at_rsp_t                            out_rsp_q;
  at_rsp_t                            result;

  assign duration_product = sixty_fourths_p5 * RECIP5;
  assign duration_full = ROUND_W'(duration_product >> RECIP5_SHIFT);
  assign duration_us = (duration_full > ROUND_W'(DURATION_MAX)) ? US_W'(DURATION_MAX) : US_W'(duration_full);

  // Zero every field the operation does not produce
  always_comb begin
    result = '0;
    result.tag = route_p5.tag;
    if (!route_p5.rate_error) begin
      if (route_p5.op == AT_OP_FIT) begin
        result.fit_length = fit_p5;
      end else begin
        result.nsym = nsym_p5;
        result.ppdu_cycles = ppdu_cycles_p5;
        result.psdu_padded = padded_p5;
        if (route_p5.op != AT_OP_TIME) begin
          result.duration_us = duration_us;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
    end else begin
      for (int client = 0; client < AT_CLIENTS; client++) begin
        out_valid_q[client] <= valid_p5 && (32'(route_p5.client) == client);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p5) begin
      out_rsp_q   <= result;
      out_error_q <= route_p5.rate_error;
    end
  end

  assign at_rsp_rsp_valid = out_valid_q[AT_CLIENT_RESP];
  assign at_rsp_rsp = out_rsp_q;
  assign at_rsp_rsp_error = out_error_q;
  assign at_ca_rsp_valid = out_valid_q[AT_CLIENT_CHAN];
  assign at_ca_rsp = out_rsp_q;
  assign at_ca_rsp_error = out_error_q;
  assign at_agg_rsp_valid = out_valid_q[AT_CLIENT_AGG];
  assign at_agg_rsp = out_rsp_q;
  assign at_agg_rsp_error = out_error_q;

endmodule
