// Receive drain checker, decryption path

module clm_dma_rx_drain_chk
  import clm_pkg::*;
  import clm_crypto_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [1:0]  read_state_q,
    input logic        split_word_ready,
    input logic        split_done,
    input logic        write_active_q,
    input logic        write_crypto_q,
    input logic        write_cry_done_q,
    input logic        pack_valid,
    input logic        pack_ready,
    input logic        pack_last,
    input logic        final_word,
    input logic        dma_cry_rx_valid,
    input logic        cry_dma_rx_ready,
    input cry_in_t     dma_cry_rx,
    input logic        cry_dma_rx_valid,
    input logic        dma_cry_rx_ready,
    input cry_out_t    cry_dma_rx
);

  localparam logic [1:0] READ_CRYPTO = 2'd2;

  int unsigned frames_in;
  int unsigned frames_out;

  // The split takes staging words only for a protected MPDU
  a_split_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (split_word_ready || split_done) |-> (read_state_q == READ_CRYPTO));

  // Decrypted words end before the bursts of the received length do
  a_pack_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (pack_valid && pack_ready) |-> (write_active_q && write_crypto_q &&
                                                   !write_cry_done_q && !final_word));

  // The writer leaves a decrypted MPDU only after its last word
  a_pack_done :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (write_active_q && write_crypto_q && final_word) |-> write_cry_done_q);

  // Beats toward the engine carry 1 to 8 octets
  a_beat_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_cry_rx_valid |-> ((dma_cry_rx.bytes != '0) && (dma_cry_rx.bytes <= 4'd8)));

  // The engine returns no more frames than it was given
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_in  <= 0;
      frames_out <= 0;
    end else begin
      if (dma_cry_rx_valid && cry_dma_rx_ready && dma_cry_rx.last) frames_in <= frames_in + 1;
      if (cry_dma_rx_valid && dma_cry_rx_ready && cry_dma_rx.last) frames_out <= frames_out + 1;
    end
  end

  a_frames_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) frames_out <= frames_in);

endmodule

bind clm_dma_rx_drain clm_dma_rx_drain_chk u_rx_drain_chk (.*);
