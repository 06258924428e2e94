# Prove mutant M27 equivalent: the ring number is the 9-bit slice [11:3] of
# the 16-bit difference, and adding in place of subtracting the base 0x1000
# changes only bits 15:13.
read_verilog -sv <<EOT
module gold (input logic [15:0] aw_addr_q, output logic [8:0] write_ring);
  localparam logic [15:0] ADDR_RING_BASE = 16'h1000;
  assign write_ring = 9'((aw_addr_q - ADDR_RING_BASE) >> 3);
endmodule
module gate (input logic [15:0] aw_addr_q, output logic [8:0] write_ring);
  localparam logic [15:0] ADDR_RING_BASE = 16'h1000;
  assign write_ring = 9'((aw_addr_q + ADDR_RING_BASE) >> 3);
endmodule
EOT
proc
miter -equiv -flatten -make_assert gold gate miter
sat -verify -prove-asserts miter
