// AES forward cipher, two rounds a cycle

module clm_crypto_aes
  import clm_crypto_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               start,
    input logic               start_wide,   // AES-256, else AES-128 from key bits 255:128
    input logic [BLOCK_W-1:0] start_block,
    input logic [  KEY_W-1:0] start_key,

    output logic               busy,
    output logic               done,
    output logic [BLOCK_W-1:0] result
);

  localparam int unsigned STEP_W = 3;
  localparam logic [STEP_W-1:0] LAST_STEP_128 = 3'd5;
  localparam logic [STEP_W-1:0] LAST_STEP_256 = 3'd7;
  localparam logic [7:0] RCON[10] = '{
      8'h01,
      8'h02,
      8'h04,
      8'h08,
      8'h10,
      8'h20,
      8'h40,
      8'h80,
      8'h1B,
      8'h36
  };

  logic               running_q;
  logic               done_q;
  logic               wide_q;
  logic [ STEP_W-1:0] step_q;
  logic [BLOCK_W-1:0] state_q;
  logic [  KEY_W-1:0] key_q;

  logic               wide;
  logic [ STEP_W-1:0] step;
  logic               last_step;
  logic [BLOCK_W-1:0] round_in;
  logic [BLOCK_W-1:0] key_a;
  logic [BLOCK_W-1:0] key_b;
  logic [        7:0] rcon_a;
  logic [        7:0] rcon_b;
  logic [       31:0] word_a;
  logic [       31:0] word_a_sub;
  logic [       31:0] word_b;
  logic [       31:0] word_b_sub;
  logic [       31:0] twist_a;
  logic [       31:0] twist_b;
  logic [BLOCK_W-1:0] key_first;
  logic [BLOCK_W-1:0] key_second;
  logic [BLOCK_W-1:0] round_key_1;
  logic [BLOCK_W-1:0] round_key_2;
  logic [BLOCK_W-1:0] sub_1;
  logic [BLOCK_W-1:0] sub_2;
  logic [BLOCK_W-1:0] round_1;
  logic [BLOCK_W-1:0] round_2;
  logic [BLOCK_W-1:0] round_1_in;
  logic [BLOCK_W-1:0] round_2_in;

  // Byte n of a block is column n / 4, row n % 4
  function automatic logic [BLOCK_W-1:0] shift_rows(input logic [BLOCK_W-1:0] in);
    logic [BLOCK_W-1:0] out;
    for (int c = 0; c < 4; c++) begin
      for (int r = 0; r < 4; r++) begin
        out[BLOCK_W-1-8*(4*c+r)-:8] = in[BLOCK_W-1-8*(4*((c+r)%4)+r)-:8];
      end
    end
    return out;
  endfunction

  function automatic logic [7:0] xtime(input logic [7:0] in);
    return {in[6:0], 1'b0} ^ (in[7] ? 8'h1B : 8'h00);
  endfunction

  function automatic logic [BLOCK_W-1:0] mix_columns(input logic [BLOCK_W-1:0] in);
    logic [BLOCK_W-1:0] out;
    logic [7:0] a[4];
    for (int c = 0; c < 4; c++) begin
      for (int r = 0; r < 4; r++) begin
        a[r] = in[BLOCK_W-1-8*(4*c+r)-:8];
      end
      for (int r = 0; r < 4; r++) begin
        out[BLOCK_W-1-8*(4*c+r)-:8] = xtime(a[r]) ^ xtime(a[(r+1)%4]) ^ a[(r+1)%4] ^ a[(r+2)%4] ^
            a[(r+3)%4];
      end
    end
    return out;
  endfunction

  // Four-word key schedule step from the previous round key and its twisted word
  function automatic logic [BLOCK_W-1:0] expand(input logic [BLOCK_W-1:0] prev,
                                                input logic [31:0] twist);
    logic [31:0] w[4];
    w[0] = prev[127:96] ^ twist;
    w[1] = prev[95:64] ^ w[0];
    w[2] = prev[63:32] ^ w[1];
    w[3] = prev[31:0] ^ w[2];
    return {w[0], w[1], w[2], w[3]};
  endfunction

  // Select the start operands or the running state
  assign wide = start ? start_wide : wide_q;
  assign step = start ? STEP_W'(1) : step_q;
  assign last_step = wide ? (step == LAST_STEP_256) : (step == LAST_STEP_128);
  assign round_in = start ? (start_block ^ start_key[KEY_W-1-:BLOCK_W]) : state_q;
  assign key_a = start ? start_key[KEY_W-1-:BLOCK_W] : key_q[KEY_W-1-:BLOCK_W];
  assign key_b = start ? start_key[BLOCK_W-1:0] : key_q[BLOCK_W-1:0];

  // Round constants of this step
  always_comb begin
    rcon_a = 8'h00;
    rcon_b = 8'h00;
    for (int s = 1; s <= 7; s++) begin
      if (step == STEP_W'(s)) begin
        rcon_a = wide ? RCON[s-1] : RCON[(2*s-2)%10];
        rcon_b = RCON[(2*s-1)%10];
      end
    end
  end

  // Expand two round keys. AES-128 chains two steps, AES-256 takes one
  // eight-word step whose second half uses SubWord without rotation.
  assign word_a = wide ? key_b[31:0] : key_a[31:0];

  for (genvar i = 0; i < 4; i++) begin : g_key_sbox
    clm_crypto_sbox u_sbox_a (
        .sbox_in (word_a[8*i+:8]),
        .sbox_out(word_a_sub[8*i+:8])
    );
    clm_crypto_sbox u_sbox_b (
        .sbox_in (word_b[8*i+:8]),
        .sbox_out(word_b_sub[8*i+:8])
    );
  end

  assign twist_a = {word_a_sub[23:0], word_a_sub[31:24]} ^ {rcon_a, 24'h0};
  assign key_first = expand(key_a, twist_a);
  assign word_b = key_first[31:0];
  assign twist_b = wide ? word_b_sub : ({word_b_sub[23:0], word_b_sub[31:24]} ^ {rcon_b, 24'h0});
  assign key_second = expand(wide ? key_b : key_first, twist_b);
  assign round_key_1 = wide ? key_b : key_first;
  assign round_key_2 = wide ? key_first : key_second;

  // Two rounds, the second without MixColumns in the last step
  assign round_1_in = round_in;

  for (genvar n = 0; n < BLOCK_BYTES; n++) begin : g_state_sbox
    clm_crypto_sbox u_sbox_1 (
        .sbox_in (round_1_in[8*n+:8]),
        .sbox_out(sub_1[8*n+:8])
    );
    clm_crypto_sbox u_sbox_2 (
        .sbox_in (round_2_in[8*n+:8]),
        .sbox_out(sub_2[8*n+:8])
    );
  end

  assign round_1 = mix_columns(shift_rows(sub_1)) ^ round_key_1;
  assign round_2_in = round_1;
  assign round_2 = (last_step ? shift_rows(sub_2) : mix_columns(shift_rows(sub_2))) ^ round_key_2;

  // Step counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      done_q <= 1'b0;
      wide_q <= 1'b0;
      step_q <= '0;
    end else begin
      done_q <= (start || running_q) && last_step;
      if (start || running_q) begin
        running_q <= !last_step;
        step_q <= step + 1'b1;
      end
      if (start) begin
        wide_q <= start_wide;
      end
    end
  end

  // State and key registers
  always_ff @(posedge clk) begin
    if (start || running_q) begin
      state_q <= round_2;
      key_q   <= wide ? {key_first, key_second} : {key_second, key_second};
    end
  end

  assign busy   = running_q;
  assign done   = done_q;
  assign result = state_q;

endmodule
