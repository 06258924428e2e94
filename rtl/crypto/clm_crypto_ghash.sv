// GHASH, 32-bit digits

module clm_crypto_ghash
  import clm_crypto_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               clear,
    input logic [BLOCK_W-1:0] hash_key,
    input logic               start,
    input logic [BLOCK_W-1:0] start_block,

    output logic               busy,
    output logic [BLOCK_W-1:0] result
);

  localparam int unsigned DIGIT_W = 32;
  localparam int unsigned DIGITS = BLOCK_W / DIGIT_W;
  localparam int unsigned COUNT_W = $clog2(DIGITS);
  localparam logic [BLOCK_W-1:0] REDUCE = {8'hE1, 120'h0};

  logic               running_q;
  logic [COUNT_W-1:0] digit_q;
  logic [BLOCK_W-1:0] operand_q;
  logic [BLOCK_W-1:0] power_q;
  logic [BLOCK_W-1:0] partial_q;
  logic [BLOCK_W-1:0] acc_q;

  logic [BLOCK_W-1:0] operand;
  logic [BLOCK_W-1:0] power;
  logic [BLOCK_W-1:0] partial;
  logic [BLOCK_W-1:0] partial_next;
  logic [BLOCK_W-1:0] power_next;
  logic               last_digit;

  // Multiply by x in the bit-reflected field of GCM
  function automatic logic [BLOCK_W-1:0] times_x(input logic [BLOCK_W-1:0] v);
    return (v >> 1) ^ (v[0] ? REDUCE : '0);
  endfunction

  // The first digit is taken in the start cycle, so a block takes four cycles
  assign operand = start ? (acc_q ^ start_block) : operand_q;
  assign power = start ? hash_key : power_q;
  assign partial = start ? '0 : partial_q;
  assign last_digit = !start && (digit_q == COUNT_W'(DIGITS - 1));

  // Multiply one digit, most significant bit first
  always_comb begin
    logic [BLOCK_W-1:0] v;
    v = power;
    partial_next = partial;
    for (int j = 0; j < DIGIT_W; j++) begin
      if (operand[BLOCK_W-1-j]) begin
        partial_next = partial_next ^ v;
      end
      v = times_x(v);
    end
    power_next = v;
  end

  // Digit counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      digit_q   <= '0;
    end else if (start) begin
      running_q <= 1'b1;
      digit_q   <= COUNT_W'(1);
    end else if (running_q) begin
      running_q <= !last_digit;
      digit_q   <= digit_q + 1'b1;
    end
  end

  // Operand, power and partial product
  always_ff @(posedge clk) begin
    if (start || running_q) begin
      operand_q <= operand << DIGIT_W;
      power_q   <= power_next;
      partial_q <= partial_next;
    end
  end

  // Running hash
  always_ff @(posedge clk) begin
    if (clear) begin
      acc_q <= '0;
    end else if (running_q && last_digit) begin
      acc_q <= partial_next;
    end
  end

  assign busy   = running_q;
  assign result = acc_q;

endmodule
