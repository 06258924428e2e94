// Crypto engine output stage

module clm_crypto_out
  import clm_pkg::*;
  import clm_crypto_pkg::*;
#(
    parameter bit RECEIVE = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Items and end-of-frame facts from the front end
    input  logic    item_valid,
    output logic    item_ready,
    input  item_t   item,
    input  logic    finish_valid,
    output logic    finish_ready,
    input  finish_t finish,

    // Counter pipeline results
    input  logic               stream_valid,
    output logic               stream_ready,
    input  logic [BLOCK_W-1:0] stream,
    input  logic               mask_valid,
    output logic               mask_ready,
    input  logic [BLOCK_W-1:0] mask,

    // MAC pipeline data and tags
    output logic               mac_valid,
    input  logic               mac_ready,
    output logic [BLOCK_W-1:0] mac_data,
    input  logic               tag_valid,
    output logic               tag_ready,
    input  logic [BLOCK_W-1:0] tag,

    // Output beats
    output logic     out_valid,
    input  logic     out_ready,
    output cry_out_t out_data
);

  localparam int unsigned BUF_BEATS = 3;

  // Beat buffer
  logic        [BUF_BEATS-1:0][63:0] buf_q;
  logic        [          1:0]       buf_count_q;
  logic        [          1:0]       buf_pos_q;
  logic        [          3:0]       buf_bytes_q;
  logic                              buf_header_q;
  logic                              buf_hold_q;
  logic                              buf_last_q;
  cry_status_e                       buf_status_q;
  logic        [KEY_GEN_W-1:0]       buf_gen_q;

  logic                              final_beat;
  logic                              held;
  logic                              emit;
  logic                              skid_ready;
  cry_out_t                          beat;
  logic                              drained;
  logic                              tail_take;
  logic                              item_take;
  logic                              block_item;
  logic                              mac_takes_input;

  // Block data
  logic        [  BLOCK_W-1:0]       clear_in;
  logic        [  BLOCK_W-1:0]       result_block;
  logic        [        127:0]       result_beats;

  // Tail
  logic        [  BLOCK_W-1:0]       mic;
  logic        [          4:0]       mic_len;
  logic        [        127:0]       mic_beats;
  logic        [        191:0]       tail;
  logic        [          4:0]       tail_total;
  logic                              mic_match;
  cry_status_e                       tail_status;

  assign final_beat = (buf_pos_q + 1'b1 == buf_count_q);
  assign held = buf_hold_q && final_beat;
  assign emit = (buf_pos_q != buf_count_q) && !held && skid_ready;
  assign drained = (buf_pos_q == buf_count_q) || (emit && final_beat);

  // Encrypt or decrypt one block, zero past its last octet
  assign block_item = (item.kind == ITEM_BLOCK);
  assign clear_in = mask_block(item.data, item.bytes);
  assign result_block = mask_block(item.data ^ stream, item.bytes);
  assign result_beats = block_to_beats(result_block);
  assign mac_takes_input = RECEIVE ? (item.cipher == CIPHER_GCMP_256) :
                                     (item.cipher == CIPHER_CCMP_128);

  assign item_take = item_valid && drained && !tail_take &&
                     (!block_item || (stream_valid && mac_ready));
  assign item_ready = item_take;
  assign stream_ready = item_take && block_item;
  assign mac_valid = item_valid && drained && !tail_take && block_item && stream_valid;
  assign mac_data = mac_takes_input ? clear_in : result_block;

  // MIC of the frame from its tag and mask
  assign mic_len = (finish.cipher == CIPHER_GCMP_256) ? 5'd16 : 5'd8;

  always_comb begin
    mic = '0;
    for (int m = 0; m < BLOCK_BYTES; m++) begin
      if (5'(m) < mic_len) begin
        mic[BLOCK_W-1-8*m-:8] = tag[BLOCK_W-1-8*m-:8] ^ mask[BLOCK_W-1-8*m-:8];
      end
    end
  end

  assign mic_beats = block_to_beats(mic);
  assign tail = {128'h0, buf_q[buf_pos_q]} | ({64'h0, mic_beats} << (8 * buf_bytes_q));
  assign tail_total = 5'(buf_bytes_q) + mic_len;
  assign mic_match = (mic == finish.rx_mic);

  always_comb begin
    if (finish.status != CRY_OK) begin
      tail_status = finish.status;
    end else if (RECEIVE && !mic_match) begin
      tail_status = CRY_MIC_FAIL;
    end else begin
      tail_status = CRY_OK;
    end
  end

  // The last data beat waits for the MIC
  assign tail_take = held && tag_valid && mask_valid && finish_valid;
  assign tag_ready = tail_take;
  assign mask_ready = tail_take;
  assign finish_ready = tail_take;

  // Buffer control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_count_q <= '0;
      buf_pos_q <= '0;
      buf_hold_q <= 1'b0;
      buf_last_q <= 1'b0;
      buf_header_q <= 1'b0;
      buf_bytes_q <= '0;
      buf_status_q <= CRY_OK;
      buf_gen_q <= '0;
    end else begin
      if (emit) begin
        buf_pos_q <= buf_pos_q + 1'b1;
      end
      if (tail_take) begin
        buf_pos_q <= '0;
        buf_hold_q <= 1'b0;
        buf_last_q <= 1'b1;
        buf_status_q <= tail_status;
        buf_gen_q <= finish.key_gen;
        if (RECEIVE) begin
          buf_count_q <= 2'd1;
        end else begin
          buf_count_q <= (tail_total > 5'd16) ? 2'd3 : 2'd2;
          buf_bytes_q <= 4'(tail_total - ((tail_total > 5'd16) ? 5'd16 : 5'd8));
        end
      end else if (item_take) begin
        buf_pos_q <= '0;
        buf_header_q <= (item.kind == ITEM_HEADER);
        buf_hold_q <= item.frame_end;
        buf_last_q <= 1'b0;
        buf_status_q <= CRY_OK;
        if (block_item && (item.bytes > 5'd8)) begin
          buf_count_q <= 2'd2;
          buf_bytes_q <= 4'(item.bytes - 5'd8);
        end else begin
          buf_count_q <= 2'd1;
          buf_bytes_q <= 4'(item.bytes);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tail_take) begin
      if (RECEIVE) begin
        buf_q[0] <= buf_q[buf_pos_q];
      end else begin
        buf_q <= tail;
      end
    end else if (item_take) begin
      buf_q <= block_item ? {64'h0, result_beats} : {128'h0, item.data[63:0]};
    end
  end

  // Output register
  always_comb begin
    beat.data = buf_q[buf_pos_q];
    beat.bytes = final_beat ? buf_bytes_q : 4'd8;
    beat.header = buf_header_q;
    beat.last = buf_last_q && final_beat;
    beat.status = buf_status_q;
    beat.key_gen = buf_gen_q;
  end

  clm_skid #(
      .WIDTH($bits(cry_out_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit),
      .in_ready (skid_ready),
      .in_data  (beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

endmodule
