// Crypto MAC pipeline

module clm_crypto_mac
  import clm_crypto_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame contexts
    input  logic     ctx_valid,
    output logic     ctx_ready,
    input  mac_ctx_t ctx,

    // Data blocks in frame order, zero past the last octet
    input  logic               data_valid,
    output logic               data_ready,
    input  logic [BLOCK_W-1:0] data,

    // Unmasked tags, one per frame
    output logic               tag_valid,
    input  logic               tag_ready,
    output logic [BLOCK_W-1:0] tag
);

  localparam int unsigned DATA_DEPTH = 4;
  localparam int unsigned TAG_DEPTH = 2;

  typedef enum logic [2:0] {
    PH_IDLE  = 3'd0,
    PH_FIRST = 3'd1,
    PH_HKEY  = 3'd2,
    PH_AAD_1 = 3'd3,
    PH_AAD_2 = 3'd4,
    PH_DATA  = 3'd5,
    PH_LEN   = 3'd6,
    PH_TAG   = 3'd7
  } phase_e;

  phase_e                          phase_q;
  mac_ctx_t                        ctx_q;
  logic     [        BLOCKS_W-1:0] count_q;
  logic     [         BLOCK_W-1:0] hash_key_q;

  logic                            gcmp;
  logic                            unit_busy;
  logic                            step;
  logic     [         BLOCK_W-1:0] operand;
  logic                            aes_start;
  logic                            aes_wide;
  logic     [         BLOCK_W-1:0] aes_block;
  logic                            aes_busy;
  logic                            aes_done;
  logic     [         BLOCK_W-1:0] aes_result;
  logic                            ghash_clear;
  logic                            ghash_start;
  logic                            ghash_busy;
  logic     [         BLOCK_W-1:0] ghash_result;
  logic                            queue_valid;
  logic                            queue_pop;
  logic     [         BLOCK_W-1:0] queue_data;
  logic     [$clog2(DATA_DEPTH):0] queue_count;
  logic                            tag_in_ready;
  logic     [ $clog2(TAG_DEPTH):0] tag_count;

  assign gcmp = (ctx_q.cipher == CIPHER_GCMP_256);
  assign unit_busy = aes_busy || ghash_busy;
  assign ctx_ready = (phase_q == PH_IDLE);

  // Operand of the next step
  always_comb begin
    unique case (phase_q)
      PH_AAD_1: operand = ctx_q.aad_1;
      PH_AAD_2: operand = ctx_q.aad_2;
      PH_DATA:  operand = queue_data;
      default:  operand = ctx_q.first;
    endcase
  end

  // A step runs when the unit is free and its operand is there
  always_comb begin
    unique case (phase_q)
      PH_FIRST, PH_AAD_1, PH_AAD_2, PH_LEN: step = !unit_busy;
      PH_HKEY: step = !unit_busy;
      PH_DATA: step = !unit_busy && queue_valid;
      PH_TAG: step = !unit_busy && tag_in_ready;
      default: step = 1'b0;
    endcase
  end

  // CBC-MAC chains through the AES result. GCMP takes the hash key from the AES first.
  assign aes_start = step && ((phase_q == PH_FIRST) ||
                              (!gcmp && ((phase_q == PH_AAD_1) || (phase_q == PH_AAD_2) ||
                                         (phase_q == PH_DATA))));
  assign aes_wide = gcmp;
  assign aes_block = (phase_q == PH_FIRST) ? (gcmp ? '0 : ctx_q.first) : (aes_result ^ operand);
  assign ghash_clear = step && (phase_q == PH_HKEY);
  assign ghash_start = step && gcmp && ((phase_q == PH_AAD_1) || (phase_q == PH_AAD_2) ||
                                        (phase_q == PH_DATA) || (phase_q == PH_LEN));
  assign queue_pop = step && (phase_q == PH_DATA);

  // Phase sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      count_q <= '0;
    end else begin
      unique case (phase_q)
        PH_IDLE: begin
          if (ctx_valid) begin
            phase_q <= PH_FIRST;
            count_q <= '0;
          end
        end
        PH_FIRST: begin
          if (step) begin
            phase_q <= gcmp ? PH_HKEY : PH_AAD_1;
          end
        end
        PH_HKEY: begin
          if (step) begin
            phase_q <= PH_AAD_1;
          end
        end
        PH_AAD_1: begin
          if (step) begin
            phase_q <= PH_AAD_2;
          end
        end
        PH_AAD_2: begin
          if (step) begin
            phase_q <= PH_DATA;
          end
        end
        PH_DATA: begin
          if (step) begin
            count_q <= count_q + 1'b1;
            if (count_q == ctx_q.blocks - 1'b1) begin
              phase_q <= gcmp ? PH_LEN : PH_TAG;
            end
          end
        end
        PH_LEN: begin
          if (step) begin
            phase_q <= PH_TAG;
          end
        end
        default: begin
          if (step) begin
            phase_q <= PH_IDLE;
          end
        end
      endcase
    end
  end

  // Context and hash key
  always_ff @(posedge clk) begin
    if (ctx_valid && ctx_ready) begin
      ctx_q <= ctx;
    end
    if (ghash_clear) begin
      hash_key_q <= aes_result;
    end
  end

  clm_crypto_aes u_aes (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (aes_start),
      .start_wide (aes_wide),
      .start_block(aes_block),
      .start_key  (ctx_q.key),
      .busy       (aes_busy),
      .done       (aes_done),
      .result     (aes_result)
  );

  clm_crypto_ghash u_ghash (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ghash_clear),
      .hash_key   (hash_key_q),
      .start      (ghash_start),
      .start_block(operand),
      .busy       (ghash_busy),
      .result     (ghash_result)
  );

  // Data blocks wait here for their step
  clm_fifo #(
      .WIDTH(BLOCK_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_valid),
      .in_ready (data_ready),
      .in_data  (data),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_data),
      .count    (queue_count)
  );

  clm_fifo #(
      .WIDTH(BLOCK_W),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (step && (phase_q == PH_TAG)),
      .in_ready (tag_in_ready),
      .in_data  (gcmp ? ghash_result : aes_result),
      .out_valid(tag_valid),
      .out_ready(tag_ready),
      .out_data (tag),
      .count    (tag_count)
  );

endmodule
