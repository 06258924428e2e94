// Completion interrupt coalescing

module clm_regs_coalesce
  import clm_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        top_coal_event,
    input  logic [ 7:0] top_coal_count,
    input  logic [15:0] top_coal_timer_us,
    output logic        coal_top_fire
);

  localparam int unsigned PRESCALE_W = 9;

  logic [PRESCALE_W-1:0] prescale_q;
  logic [           7:0] pending_q;
  logic [          15:0] elapsed_q;
  logic                  tick;
  logic [           8:0] pending_next;
  logic                  count_hit;
  logic                  timer_hit;

  // Divide the clock down to microseconds
  assign tick = (prescale_q == PRESCALE_W'(CYC_PER_US - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q <= '0;
    end else begin
      prescale_q <= tick ? '0 : prescale_q + 1'b1;
    end
  end

  // Fire on the count or on the timer, whichever comes first
  assign pending_next = {1'b0, pending_q} + 9'(top_coal_event);
  assign count_hit = top_coal_event && ((top_coal_count <= 8'd1) || (pending_next >= {1'b0, top_coal_count}));
  assign timer_hit = (pending_q != '0) && (top_coal_timer_us != '0) && tick
      && ((elapsed_q + 16'd1) >= top_coal_timer_us);
  assign coal_top_fire = count_hit || timer_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      elapsed_q <= '0;
    end else if (coal_top_fire) begin
      pending_q <= '0;
      elapsed_q <= '0;
    end else begin
      pending_q <= pending_next[8] ? 8'hFF : pending_next[7:0];
      if (pending_q == '0) begin
        elapsed_q <= '0;
      end else if (tick) begin
        elapsed_q <= elapsed_q + 16'd1;
      end
    end
  end

endmodule
