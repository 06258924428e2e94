// One-read one-write RAM checker

module clm_ram_1r1w_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input logic                     clk,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr
);

  // Controls are known and the addresses are in range
  a_en_known :
  assert property (@(posedge clk) !$isunknown({rd_en, wr_en}));

  a_rd_range :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr) && (32'(rd_addr) < DEPTH));

  a_wr_range :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr) && (32'(wr_addr) < DEPTH));

endmodule

bind clm_ram_1r1w clm_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ram_1r1w_chk (.*);
