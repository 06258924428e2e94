// Round-robin arbiter checker

module clm_arb_rr_chk #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic [N-1:0] grant,
    input logic         accept
);

  // Grant is one-hot within the requests
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  a_grant_any :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0));

  // An accepted requester waits while others ask
  logic [N-1:0] grant_q;
  logic         accepted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
      accepted_q <= 1'b0;
    end else begin
      grant_q <= grant;
      accepted_q <= accept && (grant != '0);
    end
  end

  a_no_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
    accepted_q && ((req & ~grant_q) != '0) |-> (grant != grant_q));

endmodule

bind clm_arb_rr clm_arb_rr_chk #(.N(N)) u_arb_rr_chk (.*);
