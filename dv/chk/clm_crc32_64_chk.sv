// CRC-32 checker

module clm_crc32_64_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [7:0] in_mask
);

  // Valid octets are contiguous from octet 0
  a_mask_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> (in_mask != '0) && ((in_mask & (in_mask + 8'd1)) == '0));

endmodule

bind clm_crc32_64 clm_crc32_64_chk u_crc32_64_chk (.*);
