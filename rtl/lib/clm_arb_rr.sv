// Round-robin arbiter

module clm_arb_rr #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    output logic [N-1:0] grant,
    input  logic         accept
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  // Prefer requesters above the last one accepted
  assign masked_req = req & mask_q;

  // Pick the lowest set bit of each vector
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant = req & (~req + 1'b1);

  assign grant = (masked_req != '0) ? masked_grant : plain_grant;

  // Move the mask past an accepted grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (accept && (grant != '0)) begin
      mask_q <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
