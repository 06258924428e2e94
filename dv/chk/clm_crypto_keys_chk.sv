// Crypto key cache checker

module clm_crypto_keys_chk
  import clm_pkg::*;
  import clm_crypto_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic sweep_q,
    input logic rp_valid_q,
    input logic ctrl_take,
    input logic pn_valid_q,
    input logic [$clog2(build_key_slots(SMALL_BUILD))-1:0] pn_slot_q,
    input logic [build_key_slots(SMALL_BUILD)-1:0][KEY_GEN_W-1:0] gen_q,
    input logic [build_key_slots(SMALL_BUILD)-1:0][KEY_GEN_W-1:0] lap_floor_q,
    input logic replay_take,
    input logic pn_commit_q
);

  // A slot write and its counter sweep never meet a replay check
  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_q |-> !rp_valid_q && !replay_take);

  a_commit_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctrl_take |-> !rp_valid_q && !replay_take && !sweep_q && !pn_commit_q);

  // A slot write never brings its generation back to the value it had at the start of the
  // previous period
  a_lap_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pn_valid_q && pn_commit_q |->
                   (gen_q[pn_slot_q] + 1'b1) != lap_floor_q[pn_slot_q]);

endmodule

bind clm_crypto_keys clm_crypto_keys_chk #(.SMALL_BUILD(SMALL_BUILD)) u_keys_chk (.*);
