// Reset synchronizer checker

module clm_rst_sync_chk (
    input logic clk,
    input logic rst_n_async,
    input logic rst_n_sync
);

  // Release waits two edges after the input releases
  logic [1:0] async_history_q;
  logic       sync_q;

  always_ff @(posedge clk) begin
    async_history_q <= {async_history_q[0], rst_n_async};
    sync_q <= rst_n_sync;
  end

  a_release_delay :
  assert property (@(posedge clk) rst_n_sync && !sync_q |-> (async_history_q == 2'b11));

  // Assertion follows the input at once
  a_assert_now :
  assert property (@(posedge clk) !rst_n_async |-> !rst_n_sync);

endmodule

bind clm_rst_sync clm_rst_sync_chk u_rst_sync_chk (.*);
