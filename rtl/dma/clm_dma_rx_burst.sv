// Receive drain write bursts and responses

module clm_dma_rx_burst
  import clm_pkg::*;
#(
    parameter int unsigned PTR_W   = 3,
    parameter int unsigned BURST_W = 7,
    parameter int unsigned B_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Pending MPDUs, each read at the pointer given back
    input  logic [       PTR_W:0] drain_burst_wr_ptr,
    output logic [       PTR_W:0] burst_drain_aw_ptr,
    input  logic [AXI_ADDR_W-1:0] drain_burst_aw_addr,
    input  logic [MPDU_LEN_W-1:0] drain_burst_aw_length,
    input  logic [   BURST_W-1:0] drain_burst_aw_bursts,
    output logic [       PTR_W:0] burst_drain_bd_ptr,
    input  logic [   BURST_W-1:0] drain_burst_bd_bursts,

    // Last response of an MPDU matched, and whether any of its bursts failed
    output logic burst_drain_bd_done,
    output logic burst_drain_bd_error,
    output logic burst_drain_b_room,

    // Write address channel and responses of this client
    output logic                  burst_axi_aw_valid,
    input  logic                  axi_burst_aw_ready,
    output logic [AXI_ADDR_W-1:0] burst_axi_aw_addr,
    output logic [           7:0] burst_axi_aw_len,
    input  logic                  axi_burst_b_valid,
    input  logic                  axi_burst_b_error
);

  logic [          PTR_W:0] aw_ptr_q;
  logic                     aw_loaded_q;
  logic [   AXI_ADDR_W-1:0] aw_addr_q;
  logic [     MPDU_LEN_W:0] aw_remaining_q;
  logic [              8:0] aw_to_boundary;
  logic [              8:0] aw_bytes;
  logic                     aw_take;
  logic                     aw_skip;

  logic                     b_valid;
  logic                     b_error;
  logic                     b_pop;
  logic [$clog2(B_DEPTH):0] b_count;
  logic [          PTR_W:0] bd_ptr_q;
  logic [      BURST_W-1:0] bd_seen_q;
  logic                     bd_error_q;

  // Issue write bursts, each inside one 256-octet block
  assign aw_skip = (aw_ptr_q != drain_burst_wr_ptr) && !aw_loaded_q &&
                   (drain_burst_aw_bursts == '0);
  assign aw_to_boundary = 9'd256 - 9'(aw_addr_q[7:0]);
  assign aw_bytes = (aw_remaining_q < (MPDU_LEN_W + 1)'(aw_to_boundary)) ? 9'(aw_remaining_q) :
      aw_to_boundary;
  assign burst_axi_aw_valid = aw_loaded_q;
  assign burst_axi_aw_addr = aw_addr_q;
  assign burst_axi_aw_len = 8'(((32'(aw_bytes) + 15) >> 4) - 1);
  assign aw_take = burst_axi_aw_valid && axi_burst_aw_ready;
  assign burst_drain_aw_ptr = aw_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ptr_q <= '0;
      aw_loaded_q <= 1'b0;
      aw_addr_q <= '0;
      aw_remaining_q <= '0;
    end else if (!aw_loaded_q) begin
      if (aw_skip) begin
        aw_ptr_q <= aw_ptr_q + 1'b1;
      end else if (aw_ptr_q != drain_burst_wr_ptr) begin
        aw_loaded_q <= 1'b1;
        aw_addr_q <= drain_burst_aw_addr;
        aw_remaining_q <= (MPDU_LEN_W + 1)'(drain_burst_aw_length);
      end
    end else if (aw_take) begin
      aw_addr_q <= aw_addr_q + AXI_ADDR_W'(aw_bytes);
      aw_remaining_q <= aw_remaining_q - (MPDU_LEN_W + 1)'(aw_bytes);
      if (aw_remaining_q == (MPDU_LEN_W + 1)'(aw_bytes)) begin
        aw_loaded_q <= 1'b0;
        aw_ptr_q <= aw_ptr_q + 1'b1;
      end
    end
  end

  // Queue write responses, which are always taken
  clm_fifo #(
      .WIDTH(1),
      .DEPTH(B_DEPTH)
  ) u_b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(axi_burst_b_valid),
      .in_ready(burst_drain_b_room),
      .in_data(axi_burst_b_error),
      .out_valid(b_valid),
      .out_ready(b_pop),
      .out_data(b_error),
      .count(b_count)
  );

  // Match responses to MPDUs in order
  assign b_pop = (bd_ptr_q != drain_burst_wr_ptr) && (drain_burst_bd_bursts != '0) && b_valid;
  assign burst_drain_bd_done = (bd_ptr_q != drain_burst_wr_ptr) &&
                               ((drain_burst_bd_bursts == '0) ||
                                (b_pop && (bd_seen_q + 1'b1 == drain_burst_bd_bursts)));
  assign burst_drain_bd_error = bd_error_q || (b_pop && b_error);
  assign burst_drain_bd_ptr = bd_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_ptr_q   <= '0;
      bd_seen_q  <= '0;
      bd_error_q <= 1'b0;
    end else if (burst_drain_bd_done) begin
      bd_ptr_q   <= bd_ptr_q + 1'b1;
      bd_seen_q  <= '0;
      bd_error_q <= 1'b0;
    end else if (b_pop) begin
      bd_seen_q  <= bd_seen_q + 1'b1;
      bd_error_q <= bd_error_q || b_error;
    end
  end

endmodule
