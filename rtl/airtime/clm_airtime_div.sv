// Air-time restoring divider

module clm_airtime_div #(
    parameter int unsigned DIVIDEND_W = 27,
    parameter int unsigned DIVISOR_W = 14,
    parameter int unsigned QUOTIENT_W = 16,
    parameter int unsigned BITS_PER_STAGE = 2,
    parameter int unsigned SIDE_W = 1
) (
    input logic clk,
    input logic rst_n,

    // Operands, taken every cycle
    input logic                  top_div_valid,
    input logic [DIVIDEND_W-1:0] top_div_dividend,
    input logic [ DIVISOR_W-1:0] top_div_divisor,
    input logic [    SIDE_W-1:0] top_div_side,

    // Results, a fixed number of cycles later
    output logic                  div_top_valid,
    output logic [QUOTIENT_W-1:0] div_top_quotient,
    output logic                  div_top_remainder_nonzero,
    output logic                  div_top_overflow,
    output logic [    SIDE_W-1:0] div_top_side
);

  localparam int unsigned STAGES = QUOTIENT_W / BITS_PER_STAGE;

  typedef struct packed {
    logic [DIVISOR_W-1:0]  remainder;
    logic [QUOTIENT_W-1:0] pending;
    logic [QUOTIENT_W-1:0] quotient;
    logic [DIVISOR_W-1:0]  divisor;
    logic                  overflow;
    logic [SIDE_W-1:0]     side;
  } stage_t;

  logic   [STAGES:0] valid_q;
  stage_t            stage_q [STAGES+1];

  // Load the operands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= top_div_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (top_div_valid) begin
      stage_q[0].remainder <= DIVISOR_W'(top_div_dividend[DIVIDEND_W-1:QUOTIENT_W]);
      stage_q[0].pending <= top_div_dividend[QUOTIENT_W-1:0];
      stage_q[0].quotient <= '0;
      stage_q[0].divisor <= top_div_divisor;
      stage_q[0].overflow <= 1'b0;
      stage_q[0].side <= top_div_side;
    end
  end

  // Take BITS_PER_STAGE quotient bits per stage
  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    stage_t                  next;
    logic   [   DIVISOR_W:0] candidate;
    logic   [ DIVISOR_W-1:0] remainder;
    logic   [QUOTIENT_W-1:0] pending;
    logic   [QUOTIENT_W-1:0] quotient;

    always_comb begin
      remainder = stage_q[s-1].remainder;
      pending   = stage_q[s-1].pending;
      quotient  = stage_q[s-1].quotient;
      candidate = '0;
      for (int step = 0; step < BITS_PER_STAGE; step++) begin
        candidate = {remainder, pending[QUOTIENT_W-1]};
        pending   = pending << 1;
        if (candidate >= {1'b0, stage_q[s-1].divisor}) begin
          remainder = DIVISOR_W'(candidate - {1'b0, stage_q[s-1].divisor});
          quotient  = {quotient[QUOTIENT_W-2:0], 1'b1};
        end else begin
          remainder = candidate[DIVISOR_W-1:0];
          quotient  = {quotient[QUOTIENT_W-2:0], 1'b0};
        end
      end
      next = stage_q[s-1];
      next.remainder = remainder;
      next.pending = pending;
      next.quotient = quotient;

      // Flag a quotient wider than QUOTIENT_W before the first step
      if (s == 1) begin
        next.overflow = (stage_q[0].remainder >= stage_q[0].divisor);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[s] <= 1'b0;
      end else begin
        valid_q[s] <= valid_q[s-1];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        stage_q[s] <= next;
      end
    end
  end

  // Drive the results
  assign div_top_valid = valid_q[STAGES];
  assign div_top_quotient = stage_q[STAGES].quotient;
  assign div_top_remainder_nonzero = (stage_q[STAGES].remainder != '0);
  assign div_top_overflow = stage_q[STAGES].overflow;
  assign div_top_side = stage_q[STAGES].side;

endmodule
