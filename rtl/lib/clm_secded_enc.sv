// SECDED (39,32) encoder

module clm_secded_enc (
    input  logic [31:0] data,
    output logic [38:0] codeword
);

  localparam int unsigned DATA_W = 32;
  localparam int unsigned CHECK_W = 7;

  // Hsiao columns: the first 32 weight-3 values in ascending order
  localparam logic [DATA_W-1:0][CHECK_W-1:0] COLUMNS = {
    7'h62,
    7'h61,
    7'h58,
    7'h54,
    7'h52,
    7'h51,
    7'h4C,
    7'h4A,
    7'h49,
    7'h46,
    7'h45,
    7'h43,
    7'h38,
    7'h34,
    7'h32,
    7'h31,
    7'h2C,
    7'h2A,
    7'h29,
    7'h26,
    7'h25,
    7'h23,
    7'h1C,
    7'h1A,
    7'h19,
    7'h16,
    7'h15,
    7'h13,
    7'h0E,
    7'h0D,
    7'h0B,
    7'h07
  };

  logic [CHECK_W-1:0] check;

  // Form each check bit from its row
  always_comb begin
    for (int unsigned r = 0; r < CHECK_W; r++) begin
      check[r] = 1'b0;
      for (int unsigned j = 0; j < DATA_W; j++) begin
        check[r] = check[r] ^ (data[j] & COLUMNS[j][r]);
      end
    end
  end

  assign codeword = {check, data};

endmodule
