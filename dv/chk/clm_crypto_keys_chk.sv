// Crypto key cache checker

module clm_crypto_keys_chk (
    input logic clk,
    input logic rst_n,
    input logic sweep_q,
    input logic rp_valid_q,
    input logic ctrl_take,
    input logic replay_take,
    input logic pn_commit_q
);

  // A slot write and its counter sweep never meet a replay check
  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_q |-> !rp_valid_q && !replay_take);

  a_commit_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctrl_take |-> !rp_valid_q && !replay_take && !sweep_q && !pn_commit_q);

endmodule

bind clm_crypto_keys clm_crypto_keys_chk u_keys_chk (.*);
