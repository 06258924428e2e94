// Timing synchronization function counter

module clm_ca_tsf
  import clm_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        reg_ca_tsf_wr_valid,
    input  logic [63:0] reg_ca_tsf_wr,
    output logic [63:0] ca_all_tsf
);

  localparam int unsigned PRESCALE_W = $clog2(CYC_PER_US);

  logic [PRESCALE_W-1:0] prescale_q;
  logic                  tick;
  logic [          31:0] tsf_low_q;
  logic [          31:0] tsf_high_q;
  logic                  low_wrap;

  // Divide the clock down to microseconds
  assign tick = (prescale_q == PRESCALE_W'(CYC_PER_US - 1));
  assign low_wrap = (tsf_low_q == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q <= '0;
    end else if (reg_ca_tsf_wr_valid || tick) begin
      prescale_q <= '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  // Count microseconds in two halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsf_low_q  <= '0;
      tsf_high_q <= '0;
    end else if (reg_ca_tsf_wr_valid) begin
      tsf_low_q  <= reg_ca_tsf_wr[31:0];
      tsf_high_q <= reg_ca_tsf_wr[63:32];
    end else if (tick) begin
      tsf_low_q <= tsf_low_q + 1'b1;
      if (low_wrap) begin
        tsf_high_q <= tsf_high_q + 1'b1;
      end
    end
  end

  assign ca_all_tsf = {tsf_high_q, tsf_low_q};

endmodule
