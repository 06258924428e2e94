// SECDED decoder for one staging word

module clm_stage_dec64 (
    input  logic [77:0] codeword,
    output logic [63:0] data,
    output logic        corrected,
    output logic        uncorrectable,
    output logic [13:0] syndrome
);

  logic [1:0] half_corrected;
  logic [1:0] half_uncorrectable;

  for (genvar h = 0; h < 2; h++) begin : g_half
    clm_secded_dec u_dec (
        .codeword(codeword[h*39+:39]),
        .data(data[h*32+:32]),
        .corrected(half_corrected[h]),
        .uncorrectable(half_uncorrectable[h]),
        .syndrome(syndrome[h*7+:7])
    );
  end

  assign corrected = (half_corrected != '0);
  assign uncorrectable = (half_uncorrectable != '0);

endmodule
