// SECDED encoder for one staging word

module clm_stage_enc64 (
    input  logic [63:0] data,
    output logic [77:0] codeword
);

  for (genvar h = 0; h < 2; h++) begin : g_half
    clm_secded_enc u_enc (
        .data(data[h*32+:32]),
        .codeword(codeword[h*39+:39])
    );
  end

endmodule
