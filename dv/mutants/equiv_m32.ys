# Prove mutant M32 equivalent: the extra pass of the key byte-order loop
# writes bits below bit 0 of the result, which do not exist, so every result
# bit keeps its value.
read_verilog -sv <<EOT
module gold (input logic [255:0] key, output logic [255:0] aes_key);
  always_comb begin
    for (int j = 0; j < 256 / 8; j++) begin
      aes_key[255-8*j-:8] = key[8*j+:8];
    end
  end
endmodule
module gate (input logic [255:0] key, output logic [255:0] aes_key);
  always_comb begin
    for (int j = 0; j <= 256 / 8; j++) begin
      aes_key[255-8*j-:8] = key[8*j+:8];
    end
  end
endmodule
EOT
proc
miter -equiv -flatten -make_assert gold gate miter
sat -verify -prove-asserts -enable_undef miter
