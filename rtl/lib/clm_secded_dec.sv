// SECDED (39,32) decoder

module clm_secded_dec (
    input  logic [38:0] codeword,
    output logic [31:0] data,
    output logic        corrected,
    output logic        uncorrectable,
    output logic [ 6:0] syndrome
);

  localparam int unsigned DATA_W = 32;
  localparam int unsigned CHECK_W = 7;

  // Same columns as the encoder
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

  logic [ DATA_W-1:0] data_in;
  logic [CHECK_W-1:0] check_in;
  logic [ DATA_W-1:0] flip;
  logic               check_hit;

  assign data_in  = codeword[DATA_W-1:0];
  assign check_in = codeword[DATA_W+CHECK_W-1:DATA_W];

  // Recompute the check bits against the stored ones
  always_comb begin
    for (int unsigned r = 0; r < CHECK_W; r++) begin
      syndrome[r] = check_in[r];
      for (int unsigned j = 0; j < DATA_W; j++) begin
        syndrome[r] = syndrome[r] ^ (data_in[j] & COLUMNS[j][r]);
      end
    end
  end

  // Match the syndrome against every data column
  always_comb begin
    for (int unsigned j = 0; j < DATA_W; j++) begin
      flip[j] = (syndrome == COLUMNS[j]);
    end
  end

  // A single flipped check bit leaves a syndrome of weight one
  assign check_hit = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);

  assign data = data_in ^ flip;
  assign corrected = (flip != '0) || check_hit;
  assign uncorrectable = (syndrome != '0) && !corrected;

endmodule
