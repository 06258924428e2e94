// Skid buffer checker

module clm_skid_chk #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             main_valid_q,
    input logic             skid_valid_q
);

  // Skid register fills only behind a full output register
  a_skid_behind_main :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> main_valid_q);

  // Output holds until taken
  logic             hold_q;
  logic [WIDTH-1:0] held_data_q;
  logic             ready_q;
  logic             pop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q  <= 1'b0;
      ready_q <= 1'b1;
      pop_q   <= 1'b0;
    end else begin
      hold_q  <= out_valid && !out_ready;
      ready_q <= in_ready;
      pop_q   <= out_valid && out_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_data_q <= out_data;
  end

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_q |-> out_valid && (out_data == held_data_q));

  // Ready comes from a flop, so it only rises after a pop
  a_ready_rise :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready && !ready_q |-> pop_q);

endmodule

bind clm_skid clm_skid_chk #(.WIDTH(WIDTH)) u_skid_chk (.*);
