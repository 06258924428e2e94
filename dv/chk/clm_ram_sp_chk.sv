// Single-port RAM checker

module clm_ram_sp_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input logic                     clk,
    input logic                     req,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

  // Controls are known and the address is in range
  a_req_known :
  assert property (@(posedge clk) !$isunknown(req));

  a_addr_range :
  assert property (@(posedge clk) req |-> !$isunknown({we, addr}) && (32'(addr) < DEPTH));

endmodule

bind clm_ram_sp clm_ram_sp_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ram_sp_chk (.*);
