// Crypto counter pipeline

module clm_crypto_ctr
  import clm_crypto_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame contexts
    input  logic     ctx_valid,
    output logic     ctx_ready,
    input  ctr_ctx_t ctx,

    // MIC masks, one per frame
    output logic               mask_valid,
    input  logic               mask_ready,
    output logic [BLOCK_W-1:0] mask,

    // Key stream, one block per data block
    output logic               stream_valid,
    input  logic               stream_ready,
    output logic [BLOCK_W-1:0] stream
);

  localparam int unsigned MASK_DEPTH = 2;
  localparam int unsigned STREAM_DEPTH = 4;

  ctr_ctx_t                          ctx_q;
  logic                              have_q;
  logic     [          BLOCKS_W-1:0] index_q;
  logic                              flight_q;
  logic                              flight_mask_q;

  logic                              aes_start;
  logic                              aes_busy;
  logic                              aes_done;
  logic     [           BLOCK_W-1:0] aes_result;
  logic     [           BLOCK_W-1:0] counter_block;
  logic                              to_mask;
  logic                              room;
  logic     [  $clog2(MASK_DEPTH):0] mask_count;
  logic     [$clog2(STREAM_DEPTH):0] stream_count;
  logic                              mask_in_ready;
  logic                              stream_in_ready;

  // Take the next frame once every block of this one has started
  assign ctx_ready = !have_q;

  // Count 0 masks the MIC, CCMP counts from 0 and GCMP from 1
  assign to_mask = (index_q == '0);
  assign counter_block = ctx_q.base | BLOCK_W'(32'(index_q) + 32'(ctx_q.cipher == CIPHER_GCMP_256));

  // Start a block only with room for its result
  assign room = to_mask ?
      (32'(mask_count) + 32'(flight_q && flight_mask_q) < MASK_DEPTH) :
      (32'(stream_count) + 32'(flight_q && !flight_mask_q) < STREAM_DEPTH);
  assign aes_start = have_q && !aes_busy && room;

  // Frame and block counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_q <= 1'b0;
      index_q <= '0;
      flight_q <= 1'b0;
      flight_mask_q <= 1'b0;
    end else begin
      if (ctx_valid && ctx_ready) begin
        have_q  <= 1'b1;
        index_q <= '0;
      end else if (aes_start) begin
        index_q <= index_q + 1'b1;
        if (index_q == ctx_q.blocks) begin
          have_q <= 1'b0;
        end
      end
      if (aes_start) begin
        flight_q <= 1'b1;
        flight_mask_q <= to_mask;
      end else if (aes_done) begin
        flight_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_valid && ctx_ready) begin
      ctx_q <= ctx;
    end
  end

  clm_crypto_aes u_aes (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (aes_start),
      .start_wide (ctx_q.cipher == CIPHER_GCMP_256),
      .start_block(counter_block),
      .start_key  (ctx_q.key),
      .busy       (aes_busy),
      .done       (aes_done),
      .result     (aes_result)
  );

  // Result queues
  clm_fifo #(
      .WIDTH(BLOCK_W),
      .DEPTH(MASK_DEPTH)
  ) u_mask_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aes_done && flight_mask_q),
      .in_ready (mask_in_ready),
      .in_data  (aes_result),
      .out_valid(mask_valid),
      .out_ready(mask_ready),
      .out_data (mask),
      .count    (mask_count)
  );

  clm_fifo #(
      .WIDTH(BLOCK_W),
      .DEPTH(STREAM_DEPTH)
  ) u_stream_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aes_done && !flight_mask_q),
      .in_ready (stream_in_ready),
      .in_data  (aes_result),
      .out_valid(stream_valid),
      .out_ready(stream_ready),
      .out_data (stream),
      .count    (stream_count)
  );

endmodule
