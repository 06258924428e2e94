// Crypto front end checker

module clm_crypto_front_chk
  import clm_pkg::*;
  import clm_crypto_pkg::*;
#(
    parameter bit RECEIVE = 1'b0
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        take,
    input cry_in_t                     in_data,
    input logic       [           1:0] state_q,
    input logic       [           2:0] hdr_count_q,
    input logic       [MPDU_LEN_W-1:0] offset_q,
    input cry_frame_t                  info_q,
    input logic       [           4:0] mic_len
);

  localparam logic [1:0] ST_HEADER = 2'd0;
  localparam logic [1:0] ST_BODY = 2'd3;

  // The body holds exactly its length, which on receive counts the MIC
  a_body_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take && (state_q == ST_BODY) && in_data.last |->
                   32'(offset_q) + 32'(in_data.bytes) == 32'(info_q.length));

  // At most five header beats, and a frame has data
  a_header_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take && (state_q == ST_HEADER) |-> hdr_count_q < 3'd5);

  a_data_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take && (state_q == ST_HEADER) && (hdr_count_q == '0) |->
                   in_data.frame.length != '0);

endmodule

bind clm_crypto_front clm_crypto_front_chk #(.RECEIVE(RECEIVE)) u_front_chk (.*);
