// Host DMA completion ring writer

module clm_dma_cpl_wr
  import clm_pkg::*;
#(
    parameter int unsigned PHASE_BIT = 63,
    parameter int unsigned SIDE_W = 25
) (
    input logic clk,
    input logic rst_n,

    // Ring set-up and host consumer index
    input  logic                            top_cpl_setup_valid,
    input  ring_entry_t                     top_cpl_setup,
    input  logic                            top_cpl_doorbell_valid,
    input  logic         [RING_INDEX_W-1:0] top_cpl_doorbell_index,
    output dma_ring_rd_t                    cpl_top_state,

    // Completions to write
    input  logic                  src_cpl_valid,
    output logic                  cpl_src_ready,
    input  logic [AXI_DATA_W-1:0] src_cpl_data,
    input  logic [    SIDE_W-1:0] src_cpl_side,

    // Write address and data toward the AXI port
    output logic                    cpl_axi_aw_valid,
    input  logic                    axi_cpl_aw_ready,
    output logic   [AXI_ADDR_W-1:0] cpl_axi_aw_addr,
    output logic                    cpl_axi_w_valid,
    input  logic                    axi_cpl_w_ready,
    output axi_w_t                  cpl_axi_w,

    // Write responses of this client
    input logic axi_cpl_b_valid,
    input logic axi_cpl_b_error,

    // Written completions in order
    output logic              cpl_src_done_valid,
    input  logic              src_cpl_done_ready,
    output logic [SIDE_W-1:0] cpl_src_done_side,
    output logic              cpl_src_done_error,

    // Events
    output logic cpl_top_written,
    output logic cpl_top_error
);

  localparam int unsigned FLIGHT_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(FLIGHT_DEPTH) + 1;

  ring_entry_t                    ring_q;
  logic                           halted_q;
  logic        [RING_INDEX_W-1:0] producer_q;
  logic        [RING_INDEX_W-1:0] host_q;
  logic        [RING_INDEX_W-1:0] mask;
  logic        [  RING_INDEX_W:0] ring_size;
  logic                           ring_full;
  logic                           phase;
  logic                           take;
  logic                           aw_free;
  axi_w_t                         w_in;
  logic                           w_in_ready;
  logic        [             1:0] w_count;
  logic                           side_in_ready;
  logic                           side_valid;
  logic        [      SIDE_W-1:0] side;
  logic        [     COUNT_W-1:0] side_count;
  logic                           done_in_ready;
  logic        [     COUNT_W-1:0] done_count;

  // Ring state
  assign mask = RING_INDEX_W'((32'd1 << ring_q.size_exp) - 1);
  assign ring_size = (RING_INDEX_W + 1)'(32'd1 << ring_q.size_exp);
  assign ring_full = ((RING_INDEX_W + 1)'(producer_q - host_q) >= ring_size);
  assign phase = !producer_q[ring_q.size_exp];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= '0;
      producer_q <= '0;
      host_q <= '0;
    end else if (top_cpl_setup_valid) begin
      ring_q <= top_cpl_setup;
      producer_q <= '0;
      host_q <= '0;
    end else begin
      if (top_cpl_doorbell_valid) begin
        host_q <= top_cpl_doorbell_index;
      end
      if (take) begin
        producer_q <= producer_q + 1'b1;
      end
    end
  end

  // Halt at a failed write until the host writes the ring entry again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= 1'b0;
    end else if (top_cpl_setup_valid) begin
      halted_q <= 1'b0;
    end else if (axi_cpl_b_valid && axi_cpl_b_error) begin
      halted_q <= 1'b1;
    end
  end

  always_comb begin
    cpl_top_state = '0;
    cpl_top_state.ring = ring_q;
    cpl_top_state.host_index = host_q;
    cpl_top_state.hw_index = producer_q;
    cpl_top_state.halted = halted_q;
  end

  // Take a completion when the ring has room and the address register is free
  assign aw_free = !cpl_axi_aw_valid || axi_cpl_aw_ready;
  assign take = src_cpl_valid && ring_q.valid && !halted_q && !ring_full && aw_free && w_in_ready
                && ((32'(side_count) + 32'(done_count)) < FLIGHT_DEPTH);
  assign cpl_src_ready = take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_axi_aw_valid <= 1'b0;
      cpl_axi_aw_addr  <= '0;
    end else if (aw_free) begin
      cpl_axi_aw_valid <= take;
      if (take) begin
        cpl_axi_aw_addr <= ring_q.base + {(AXI_ADDR_W - 4)'(producer_q & mask), 4'd0};
      end
    end
  end

  // Hold the beat with its phase until the port sends it
  always_comb begin
    w_in.data = src_cpl_data;
    w_in.data[PHASE_BIT] = phase;
    w_in.strb = '1;
    w_in.last = 1'b1;
  end

  clm_fifo #(
      .WIDTH($bits(axi_w_t)),
      .DEPTH(2)
  ) u_w (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(take),
      .in_ready(w_in_ready),
      .in_data(w_in),
      .out_valid(cpl_axi_w_valid),
      .out_ready(axi_cpl_w_ready),
      .out_data(cpl_axi_w),
      .count(w_count)
  );

  // Keep each completion until its response
  clm_fifo #(
      .WIDTH(SIDE_W),
      .DEPTH(FLIGHT_DEPTH)
  ) u_side (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(take),
      .in_ready(side_in_ready),
      .in_data(src_cpl_side),
      .out_valid(side_valid),
      .out_ready(axi_cpl_b_valid),
      .out_data(side),
      .count(side_count)
  );

  clm_fifo #(
      .WIDTH(SIDE_W + 1),
      .DEPTH(FLIGHT_DEPTH)
  ) u_done (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(axi_cpl_b_valid),
      .in_ready(done_in_ready),
      .in_data({side, axi_cpl_b_error}),
      .out_valid(cpl_src_done_valid),
      .out_ready(src_cpl_done_ready),
      .out_data({cpl_src_done_side, cpl_src_done_error}),
      .count(done_count)
  );

  // Events on each response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_top_written <= 1'b0;
      cpl_top_error   <= 1'b0;
    end else begin
      cpl_top_written <= axi_cpl_b_valid && !axi_cpl_b_error;
      cpl_top_error   <= axi_cpl_b_valid && axi_cpl_b_error;
    end
  end

endmodule
