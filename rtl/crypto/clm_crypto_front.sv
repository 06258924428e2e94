// Crypto engine front end

module clm_crypto_front
  import clm_pkg::*;
  import clm_crypto_pkg::*;
#(
    parameter bit RECEIVE = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Frame beats
    input  logic    in_valid,
    output logic    in_ready,
    input  cry_in_t in_data,

    // Key read
    output logic                      key_req_valid,
    input  logic                      key_req_ready,
    output logic     [KEY_SLOT_W-1:0] key_req_slot,
    input  logic                      key_rsp_valid,
    input  key_rsp_t                  key_rsp,

    // Contexts of the counter and MAC pipelines
    output logic     ctr_ctx_valid,
    input  logic     ctr_ctx_ready,
    output ctr_ctx_t ctr_ctx,
    output logic     mac_ctx_valid,
    input  logic     mac_ctx_ready,
    output mac_ctx_t mac_ctx,

    // Items and end-of-frame facts toward the output stage
    output logic    item_valid,
    input  logic    item_ready,
    output item_t   item,
    output logic    finish_valid,
    input  logic    finish_ready,
    output finish_t finish
);

  localparam int unsigned HDR_BYTES = 8 * HDR_BEATS;
  localparam logic [7:0] CCMP_B0_FLAGS = 8'h59;
  localparam logic [7:0] CCMP_CTR_FLAGS = 8'h01;
  localparam int unsigned FC_PROTECTED_BIT = 14;

  typedef enum logic [1:0] {
    ST_HEADER  = 2'd0,
    ST_CONTEXT = 2'd1,
    ST_SEC     = 2'd2,
    ST_BODY    = 2'd3
  } state_e;

  state_e                                      state_q;
  logic        [$clog2(HDR_BEATS+1)-1:0]       hdr_count_q;
  logic        [          HDR_BEATS-1:0][63:0] hdr_q;
  cry_frame_t                                  info_q;
  logic                                        key_wait_q;
  logic                                        key_have_q;
  key_rsp_t                                    key_q;
  logic                                        ctr_sent_q;
  logic                                        mac_sent_q;
  logic        [         MPDU_LEN_W-1:0]       offset_q;
  logic                                        half_q;
  logic        [                   63:0]       low_q;
  logic        [                    1:0][63:0] window_q;

  // Header fields
  logic        [        8*HDR_BYTES-1:0]       hdr;
  logic        [                    7:0]       fc_0;
  logic        [                    7:0]       fc_1;
  logic                                        four_addr;
  logic                                        qos;
  logic        [                    7:0]       qos_control;
  logic        [                    7:0]       qos_mask;
  logic        [                    7:0]       aad_len;
  logic        [                    7:0]       aad           [32];
  logic        [                    7:0]       ccmp_aad      [32];
  logic        [                    7:0]       nonce         [13];
  logic        [                   47:0]       a2;
  logic        [                   47:0]       pn_be;
  cipher_e                                     cipher;
  logic        [              KEY_W-1:0]       aes_key;
  logic        [            BLOCK_W-1:0]       aad_block_1;
  logic        [            BLOCK_W-1:0]       aad_block_2;
  logic        [            BLOCK_W-1:0]       b0;
  logic        [            BLOCK_W-1:0]       ccmp_base;
  logic        [            BLOCK_W-1:0]       length_block;
  logic        [           BLOCKS_W-1:0]       blocks;
  logic        [         MPDU_LEN_W-1:0]       data_length;
  logic                                        too_short;

  // Body beats
  logic                                        take;
  logic                                        context_done;
  logic        [         MPDU_LEN_W-1:0]       remain;
  logic        [                    3:0]       payload_bytes;
  logic                                        payload_end;
  logic        [                   63:0]       hdr_beat;
  logic        [                  191:0]       tail;
  logic        [                    4:0]       mic_len;
  logic        [            BLOCK_W-1:0]       rx_mic;
  cry_status_e                                 status;

  // Accept beats
  always_comb begin
    in_ready = 1'b0;
    unique case (state_q)
      ST_HEADER: in_ready = item_ready && in_data.header;
      ST_BODY:   in_ready = item_ready && finish_ready;
      default:   in_ready = 1'b0;
    endcase
  end

  assign take = in_valid && in_ready;

  // Frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_HEADER;
      hdr_count_q <= '0;
      key_wait_q <= 1'b0;
      key_have_q <= 1'b0;
      ctr_sent_q <= 1'b0;
      mac_sent_q <= 1'b0;
      offset_q <= '0;
      half_q <= 1'b0;
    end else begin
      unique case (state_q)
        ST_HEADER: begin
          if (take) begin
            if (hdr_count_q == '0) begin
              key_wait_q <= 1'b1;
            end
            if (hdr_count_q != ($bits(hdr_count_q))'(HDR_BEATS)) begin
              hdr_count_q <= hdr_count_q + 1'b1;
            end
          end else if (in_valid && !in_data.header && (hdr_count_q != '0)) begin
            state_q <= ST_CONTEXT;
          end
        end
        ST_CONTEXT: begin
          if (ctr_ctx_valid && ctr_ctx_ready) begin
            ctr_sent_q <= 1'b1;
          end
          if (mac_ctx_valid && mac_ctx_ready) begin
            mac_sent_q <= 1'b1;
          end
          if (context_done) begin
            ctr_sent_q <= 1'b0;
            mac_sent_q <= 1'b0;
            state_q <= RECEIVE ? ST_BODY : ST_SEC;
          end
        end
        ST_SEC: begin
          if (item_ready) begin
            state_q <= ST_BODY;
          end
        end
        default: begin
          if (take) begin
            offset_q <= offset_q + MPDU_LEN_W'(8);
            if (payload_bytes != '0) begin
              half_q <= !half_q && !payload_end;
            end
            if (in_data.last) begin
              state_q <= ST_HEADER;
              hdr_count_q <= '0;
              key_have_q <= 1'b0;
              offset_q <= '0;
              half_q <= 1'b0;
            end
          end
        end
      endcase

      // Key read, one per frame
      if (key_req_valid && key_req_ready) begin
        key_wait_q <= 1'b0;
      end
      if (key_rsp_valid) begin
        key_have_q <= 1'b1;
      end
    end
  end

  // Frame data registers
  always_ff @(posedge clk) begin
    if (take && (state_q == ST_HEADER)) begin
      if (hdr_count_q == '0) begin
        info_q <= in_data.frame;
        hdr_q  <= '0;
      end
      for (int b = 0; b < HDR_BEATS; b++) begin
        if (hdr_count_q == ($bits(hdr_count_q))'(b)) begin
          hdr_q[b] <= in_data.data;
        end
      end
    end
    if (key_rsp_valid) begin
      key_q <= key_rsp;
    end
    if (take && (state_q == ST_BODY)) begin
      window_q <= {window_q[0], in_data.data};
      if (!half_q) begin
        low_q <= in_data.data;
      end
    end
  end

  assign key_req_valid = key_wait_q;
  assign key_req_slot = info_q.key_slot;

  // Header fields, AAD and nonce
  assign hdr = hdr_q;
  assign fc_0 = hdr[7:0];
  assign fc_1 = hdr[15:8];
  assign four_addr = fc_1[0] && fc_1[1];
  assign qos = fc_0[7];
  assign qos_control = four_addr ? hdr[8*30+:8] : hdr[8*24+:8];
  assign qos_mask = key_q.entry.spp_amsdu ? 8'h8F : 8'h0F;
  assign aad_len = 8'd22 + (four_addr ? 8'd6 : 8'd0) + (qos ? 8'd2 : 8'd0);
  assign a2 = hdr[8*10+:48];

  always_comb begin
    for (int k = 0; k < 32; k++) begin
      aad[k] = 8'h00;
    end
    aad[0] = fc_0 & 8'h8F;
    aad[1] = ((fc_1 & 8'hC7) | 8'h40) & (qos ? 8'h7F : 8'hFF);
    for (int k = 2; k < 20; k++) begin
      aad[k] = hdr[8*(k+2)+:8];
    end
    aad[20] = hdr[8*22+:8] & 8'h0F;
    if (four_addr) begin
      for (int k = 22; k < 28; k++) begin
        aad[k] = hdr[8*(k+2)+:8];
      end
      if (qos) begin
        aad[28] = qos_control & qos_mask;
      end
    end else if (qos) begin
      aad[22] = qos_control & qos_mask;
    end
    ccmp_aad[0] = 8'h00;
    ccmp_aad[1] = aad_len;
    for (int k = 2; k < 32; k++) begin
      ccmp_aad[k] = aad[k-2];
    end
  end

  // PN with PN5 first, as the nonce takes it
  always_comb begin
    for (int k = 0; k < 6; k++) begin
      pn_be[47-8*k-:8] = info_q.pn[8*(5-k)+:8];
    end
    nonce[0] = qos ? {4'h0, qos_control[3:0]} : 8'h00;
    for (int k = 0; k < 6; k++) begin
      nonce[1+k] = a2[8*k+:8];
      nonce[7+k] = pn_be[47-8*k-:8];
    end
  end

  // Blocks in AES byte order
  always_comb begin
    cipher = key_q.valid ? key_q.entry.cipher : CIPHER_CCMP_128;
    for (int k = 0; k < BLOCK_BYTES; k++) begin
      aad_block_1[BLOCK_W-1-8*k-:8] = (cipher == CIPHER_GCMP_256) ? aad[k] : ccmp_aad[k];
      aad_block_2[BLOCK_W-1-8*k-:8] = (cipher == CIPHER_GCMP_256) ? aad[16+k] : ccmp_aad[16+k];
    end
    b0[BLOCK_W-1-:8] = CCMP_B0_FLAGS;
    ccmp_base[BLOCK_W-1-:8] = CCMP_CTR_FLAGS;
    for (int k = 0; k < 13; k++) begin
      b0[BLOCK_W-9-8*k-:8] = nonce[k];
      ccmp_base[BLOCK_W-9-8*k-:8] = nonce[k];
    end
    b0[15:0] = 16'(data_length);
    ccmp_base[15:0] = 16'h0000;
    length_block = {61'(aad_len), 3'b000, 61'(data_length), 3'b000};
  end

  assign aes_key = key_to_aes(key_q.entry.key);
  assign blocks = BLOCKS_W'((32'(data_length) + 32'd15) >> 4);

  // Contexts
  assign ctr_ctx.cipher = cipher;
  assign ctr_ctx.key = aes_key;
  assign ctr_ctx.base = (cipher == CIPHER_GCMP_256) ? {a2[7:0], a2[15:8], a2[23:16], a2[31:24],
                                                       a2[39:32], a2[47:40], pn_be, 32'h0} :
                                                      ccmp_base;
  assign ctr_ctx.blocks = blocks;
  assign mac_ctx.cipher = cipher;
  assign mac_ctx.key = aes_key;
  assign mac_ctx.first = (cipher == CIPHER_GCMP_256) ? length_block : b0;
  assign mac_ctx.aad_1 = aad_block_1;
  assign mac_ctx.aad_2 = aad_block_2;
  assign mac_ctx.blocks = blocks;

  assign ctr_ctx_valid = (state_q == ST_CONTEXT) && key_have_q && !ctr_sent_q;
  assign mac_ctx_valid = (state_q == ST_CONTEXT) && key_have_q && !mac_sent_q;
  assign context_done = (ctr_sent_q || (ctr_ctx_valid && ctr_ctx_ready)) &&
                        (mac_sent_q || (mac_ctx_valid && mac_ctx_ready));

  // Take the MIC off a received length once the key names the cipher. A
  // body no longer than its MIC is run as one data octet and fails.
  assign too_short = RECEIVE && (info_q.length <= MPDU_LEN_W'(mic_len));
  assign data_length = !RECEIVE ? info_q.length :
                       too_short ? MPDU_LEN_W'(1) : info_q.length - MPDU_LEN_W'(mic_len);

  // Body octets of this beat that are data
  assign remain = data_length - offset_q;
  assign payload_bytes = (offset_q >= data_length) ? 4'd0 :
                         (remain >= MPDU_LEN_W'(8)) ? 4'd8 : 4'(remain);
  assign payload_end = (payload_bytes != '0) && (remain <= MPDU_LEN_W'(8));

  // Items: header beats, security header, data blocks
  always_comb begin
    hdr_beat = in_data.data;
    if (!RECEIVE && (hdr_count_q == '0)) begin
      hdr_beat[FC_PROTECTED_BIT] = 1'b1;
    end
    item = '0;
    item_valid = 1'b0;
    unique case (state_q)
      ST_HEADER: begin
        item_valid = in_valid && in_data.header;
        item.kind  = ITEM_HEADER;
        item.data  = {64'h0, hdr_beat};
        item.bytes = {1'b0, in_data.bytes};
      end
      ST_SEC: begin
        item_valid = 1'b1;
        item.kind = ITEM_SEC;
        item.data = {
          64'h0, info_q.pn[47:16], SEC_EXT_IV | {info_q.key_id, 6'h00}, 8'h00, info_q.pn[15:0]
        };
        item.bytes = 5'd8;
      end
      ST_BODY: begin
        item_valid = in_valid && finish_ready && (payload_bytes != '0) && (half_q || payload_end);
        item.kind = ITEM_BLOCK;
        item.cipher = cipher;
        item.data = half_q ? beats_to_block({in_data.data, low_q}) :
            beats_to_block({64'h0, in_data.data});
        item.bytes = (half_q ? 5'd8 : 5'd0) + 5'(payload_bytes);
        item.frame_end = payload_end;
      end
      default: item_valid = 1'b0;
    endcase
  end

  // Received MIC from the last three beats
  assign tail = {in_data.data, window_q[0], window_q[1]};
  assign mic_len = (cipher == CIPHER_GCMP_256) ? 5'd16 : 5'd8;

  always_comb begin
    rx_mic = '0;
    for (int m = 0; m < BLOCK_BYTES; m++) begin
      if (5'(m) < mic_len) begin
        rx_mic[BLOCK_W-1-8*m-:8] = tail[8*(5'd16+5'(in_data.bytes)-mic_len+5'(m))+:8];
      end
    end
  end

  // End-of-frame facts
  always_comb begin
    if (!key_q.valid) begin
      status = CRY_NO_KEY;
    end else if (!RECEIVE && (key_q.key_gen != info_q.key_gen)) begin
      status = CRY_KEY_CHANGED;
    end else if (too_short) begin
      status = CRY_MIC_FAIL;
    end else begin
      status = CRY_OK;
    end
  end

  assign finish_valid   = (state_q == ST_BODY) && in_valid && in_data.last && item_ready;
  assign finish.cipher  = cipher;
  assign finish.status  = status;
  assign finish.key_gen = key_q.key_gen;
  assign finish.rx_mic  = RECEIVE ? rx_mic : '0;

endmodule
