// Receive drain packing of decrypted beats

module clm_dma_rx_pack
  import clm_pkg::*;
  import clm_crypto_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Beats from the receive engine, header beats first
    input  logic     cry_pack_valid,
    output logic     pack_cry_ready,
    input  cry_out_t cry_pack,

    // Words with the plaintext right behind the MAC header
    output logic                         pack_drain_valid,
    input  logic                         drain_pack_ready,
    output logic        [          63:0] pack_drain_data,
    output logic        [           3:0] pack_drain_bytes,
    output logic                         pack_drain_last,
    output cry_status_e                  pack_drain_status,
    output logic        [ KEY_GEN_W-1:0] pack_drain_key_gen,
    output logic        [MPDU_LEN_W-1:0] pack_drain_octets
);

  localparam int unsigned WORD_BYTES = 8;

  logic        [          63:0] acc_q;
  logic        [           3:0] fill_q;
  logic                         flush_q;
  logic        [MPDU_LEN_W-1:0] octets_q;
  cry_status_e                  status_q;
  logic        [ KEY_GEN_W-1:0] key_gen_q;
  logic        [MPDU_LEN_W-1:0] end_octets_q;

  logic        [          63:0] masked;
  logic        [         127:0] joined;
  logic        [           4:0] total;
  logic                         full_word;
  logic                         take;

  // Append the beat to the octets held
  always_comb begin
    masked = '0;
    for (int i = 0; i < WORD_BYTES; i++) begin
      if (4'(i) < cry_pack.bytes) begin
        masked[8*i+:8] = cry_pack.data[8*i+:8];
      end
    end
  end

  assign joined = {64'd0, acc_q} | ({64'd0, masked} << (8 * fill_q));
  assign total = 5'(fill_q) + 5'(cry_pack.bytes);
  assign full_word = (total >= 5'(WORD_BYTES));

  // A last beat that leaves octets over is followed by one flush word
  assign pack_cry_ready = drain_pack_ready && !flush_q;
  assign take = cry_pack_valid && pack_cry_ready;

  always_comb begin
    if (flush_q) begin
      pack_drain_valid = 1'b1;
      pack_drain_data = acc_q;
      pack_drain_bytes = fill_q;
      pack_drain_last = 1'b1;
      pack_drain_status = status_q;
      pack_drain_key_gen = key_gen_q;
      pack_drain_octets = end_octets_q;
    end else begin
      pack_drain_valid = cry_pack_valid && (full_word || cry_pack.last);
      pack_drain_data = joined[63:0];
      pack_drain_bytes = full_word ? 4'(WORD_BYTES) : 4'(total);
      pack_drain_last = cry_pack.last && (total <= 5'(WORD_BYTES));
      pack_drain_status = cry_pack.status;
      pack_drain_key_gen = cry_pack.key_gen;
      pack_drain_octets = octets_q + MPDU_LEN_W'(cry_pack.bytes);
    end
  end

  // Octets above the fill level are kept zero, because the next beat is ORed in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
      fill_q <= '0;
      flush_q <= 1'b0;
      octets_q <= '0;
    end else if (flush_q) begin
      if (drain_pack_ready) begin
        acc_q <= '0;
        fill_q <= '0;
        flush_q <= 1'b0;
      end
    end else if (take) begin
      octets_q <= cry_pack.last ? '0 : octets_q + MPDU_LEN_W'(cry_pack.bytes);
      if (full_word) begin
        acc_q <= joined[127:64];
        fill_q <= 4'(total - 5'(WORD_BYTES));
        flush_q <= cry_pack.last && (total > 5'(WORD_BYTES));
      end else if (cry_pack.last) begin
        acc_q <= '0;
        fill_q <= '0;
      end else begin
        acc_q <= joined[63:0];
        fill_q <= 4'(total);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && cry_pack.last) begin
      status_q <= cry_pack.status;
      key_gen_q <= cry_pack.key_gen;
      end_octets_q <= octets_q + MPDU_LEN_W'(cry_pack.bytes);
    end
  end

endmodule
