// Builder staging word packer

module clm_tx_build_pack (
    input logic clk,
    input logic rst_n,

    // Start of an MPDU
    input logic bld_pack_clear,

    // Beats of the MPDU, 1 to 8 octets each
    input  logic        bld_pack_in_valid,
    output logic        pack_bld_in_ready,
    input  logic [63:0] bld_pack_in_data,
    input  logic [ 3:0] bld_pack_in_bytes,
    input  logic        bld_pack_in_last,

    // Staging words
    output logic        pack_bld_word_valid,
    input  logic        bld_pack_word_take,
    output logic [63:0] pack_bld_word_data,
    output logic        pack_bld_done
);

  localparam int unsigned ACC_BYTES = 16;

  logic [ACC_BYTES*8-1:0] acc_q;
  logic [            4:0] len_q;
  logic                   last_seen_q;
  logic [            4:0] len_left;
  logic                   in_take;
  logic [           63:0] in_masked;

  // Hold up to two words, the last one partial only at the end of the MPDU
  assign pack_bld_word_valid = (len_q >= 5'd8) || (last_seen_q && (len_q != '0));
  assign pack_bld_word_data = acc_q[63:0];
  assign pack_bld_done = last_seen_q && (len_q == '0);

  assign len_left = bld_pack_word_take ? ((len_q >= 5'd8) ? len_q - 5'd8 : '0) : len_q;
  // Take a beat while at most one word is held, so the ready does not wait for staging
  assign pack_bld_in_ready = !last_seen_q && (len_q <= 5'd8);
  assign in_take = bld_pack_in_valid && pack_bld_in_ready;

  // Zero the octets past the beat's length
  always_comb begin
    for (int j = 0; j < 8; j++) begin
      in_masked[8*j+:8] = (4'(j) < bld_pack_in_bytes) ? bld_pack_in_data[8*j+:8] : 8'h00;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
      len_q <= '0;
      last_seen_q <= 1'b0;
    end else begin
      if (bld_pack_word_take || in_take) begin
        acc_q <= (bld_pack_word_take ? (acc_q >> 64) : acc_q) |
                 (in_take ? ((ACC_BYTES*8)'(in_masked) << (8 * len_left)) : '0);
        len_q <= len_left + (in_take ? 5'(bld_pack_in_bytes) : 5'd0);
      end
      if (in_take && bld_pack_in_last) begin
        last_seen_q <= 1'b1;
      end
      if (bld_pack_clear) begin
        last_seen_q <= 1'b0;
      end
    end
  end

endmodule
