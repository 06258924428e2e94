// FIFO checker

module clm_fifo_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH):0] count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH) + 1;

  logic push;
  logic pop;
  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Bounds
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(DEPTH));

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  // Count follows the handshakes
  logic               step_valid_q;
  logic [COUNT_W-1:0] count_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
      count_expected_q <= '0;
    end else begin
      step_valid_q <= 1'b1;
      count_expected_q <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid_q |-> count == count_expected_q);

  // Output holds until taken
  logic             hold_q;
  logic [WIDTH-1:0] held_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_data_q <= out_data;
  end

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_q |-> out_valid && (out_data == held_data_q));

endmodule

bind clm_fifo clm_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (.*);
