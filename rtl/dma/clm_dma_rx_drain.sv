// Host DMA receive drain

module clm_dma_rx_drain
  import clm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic [15:0] cfg_rx_buf_size,

    // Committed and skipped entries from receive staging
    input  logic        stg_dma_rx_valid,
    output logic        dma_stg_rx_ready,
    input  logic           [63:0] stg_dma_rx_data,
    input  rx_stage_info_t        stg_dma_rx_info,
    input  logic                  stg_dma_rx_last,
    input  logic                  stg_dma_rx_error,

    // Free host buffers
    input  logic                  rxbuf_drain_valid,
    output logic                  drain_rxbuf_ready,
    input  logic [AXI_ADDR_W-1:0] rxbuf_drain_addr,
    input  logic [          15:0] rxbuf_drain_index,

    // Write address and data toward the AXI port
    output logic                    drain_axi_aw_valid,
    input  logic                    axi_drain_aw_ready,
    output logic   [AXI_ADDR_W-1:0] drain_axi_aw_addr,
    output logic   [           7:0] drain_axi_aw_len,
    output logic                    drain_axi_w_valid,
    input  logic                    axi_drain_w_ready,
    output axi_w_t                  drain_axi_w,

    // Write responses of this client
    input logic axi_drain_b_valid,
    input logic axi_drain_b_error,

    // Results toward the reorder engine and the completion ring
    output logic        dma_ror_result_valid,
    output ror_result_t dma_ror_result,
    output logic        drain_rxcpl_valid,
    input  logic        rxcpl_drain_ready,
    output rx_cpl_t     drain_rxcpl,

    // Error event
    output logic drain_top_error
);

  localparam int unsigned PEND_DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(PEND_DEPTH);
  localparam int unsigned W_DEPTH = 4;
  localparam int unsigned B_DEPTH = 16;
  localparam int unsigned BURST_W = 7;

  typedef enum logic [1:0] {
    DRAIN_HEADER  = 2'd0,
    DRAIN_DATA    = 2'd1,
    DRAIN_DISCARD = 2'd2
  } drain_state_e;

  // One MPDU between its header and its result
  typedef struct packed {
    rx_stage_hdr_t         hdr;
    logic [AXI_ADDR_W-1:0] addr;
    logic [15:0]           buf_index;
    logic [BURST_W-1:0]    bursts;
    rx_stage_info_t        info;
    logic                  too_long;
  } pend_t;

  drain_state_e                   state_q;
  rx_stage_hdr_t                  hdr;
  logic                           take_header;
  logic                           take_word;
  logic                           skip_header;
  logic                           too_long;
  logic          [   BURST_W-1:0] header_bursts;

  pend_t                          pend_q         [PEND_DEPTH];
  logic          [PEND_DEPTH-1:0] ecc_q;
  logic          [PEND_DEPTH-1:0] write_error_q;
  logic          [       PTR_W:0] wr_ptr_q;
  logic          [       PTR_W:0] aw_ptr_q;
  logic          [       PTR_W:0] bd_ptr_q;
  logic          [       PTR_W:0] rd_ptr_q;
  logic                           pend_full;

  logic          [          10:0] words_left_q;
  logic          [MPDU_LEN_W-1:0] bytes_left_q;
  logic          [           4:0] burst_left_q;
  logic          [          10:0] beats_left_q;
  logic                           half_q;
  logic          [          63:0] low_q;
  logic                           ecc_sticky_q;
  logic                           final_word;
  logic                           beat_push;
  logic                           w_in_ready;
  axi_w_t                         w_in;
  logic          [           4:0] beat_bytes;
  logic                           burst_end;
  logic          [     PTR_W-1:0] data_slot_q;
  logic          [           2:0] w_count;

  pend_t                          aw_entry;
  logic                           aw_loaded_q;
  logic          [AXI_ADDR_W-1:0] aw_addr_q;
  logic          [  MPDU_LEN_W:0] aw_remaining_q;
  logic          [           8:0] aw_to_boundary;
  logic          [           8:0] aw_bytes;
  logic                           aw_take;
  logic                           aw_skip;

  logic                           b_valid;
  logic                           b_error;
  logic                           b_pop;
  logic                           b_in_ready;
  logic          [           4:0] b_count;
  pend_t                          bd_entry;
  logic          [   BURST_W-1:0] bd_seen_q;
  logic                           bd_error_q;
  logic                           bd_done;

  pend_t                          rd_entry;
  logic          [     PTR_W-1:0] rd_slot;
  logic                           rd_ready;
  rx_status_e                     rd_status;
  logic                           retire;

  // Accept a header once a buffer and a pending slot are free
  assign hdr = rx_stage_hdr_t'(stg_dma_rx_data);
  assign skip_header = hdr.skip;
  // Count the MPDU without its FCS, which is written to the buffer too
  function automatic logic [MPDU_LEN_W-1:0] body_length(input logic [MPDU_LEN_W-1:0] length);
    return (length > MPDU_LEN_W'(FCS_LEN)) ? length - MPDU_LEN_W'(FCS_LEN) : '0;
  endfunction

  assign too_long = (32'(hdr.length) > 32'(cfg_rx_buf_size));
  assign pend_full = (wr_ptr_q[PTR_W] != rd_ptr_q[PTR_W]) && (wr_ptr_q[PTR_W-1:0] == rd_ptr_q[PTR_W-1:0]);
  assign header_bursts = (too_long || stg_dma_rx_error) ? '0
      : BURST_W'(((32'(rxbuf_drain_addr[7:0]) + 32'(hdr.length) - 1) >> 8) + 1);

  assign take_header = (state_q == DRAIN_HEADER) && stg_dma_rx_valid
                       && (skip_header || (rxbuf_drain_valid && !pend_full));
  assign drain_rxbuf_ready = take_header && !skip_header;
  assign take_word = stg_dma_rx_valid && (((state_q == DRAIN_DATA) && ((half_q || final_word) ? w_in_ready : 1'b1))
                                          || (state_q == DRAIN_DISCARD));
  assign dma_stg_rx_ready = take_header || take_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DRAIN_HEADER;
    end else begin
      case (state_q)
        DRAIN_HEADER: begin
          if (take_header && !stg_dma_rx_last) begin
            state_q <= (skip_header || too_long) ? DRAIN_DISCARD : DRAIN_DATA;
          end
        end
        DRAIN_DATA: begin
          if (take_word && final_word) begin
            state_q <= stg_dma_rx_last ? DRAIN_HEADER : DRAIN_DISCARD;
          end
        end
        default: begin
          if (take_word && stg_dma_rx_last) begin
            state_q <= DRAIN_HEADER;
          end
        end
      endcase
    end
  end

  // Record the MPDU
  always_ff @(posedge clk) begin
    if (drain_rxbuf_ready) begin
      pend_q[wr_ptr_q[PTR_W-1:0]] <= '{
          hdr: hdr,
          addr: rxbuf_drain_addr,
          buf_index: rxbuf_drain_index,
          bursts: header_bursts,
          info: stg_dma_rx_info,
          too_long: too_long
      };
    end
  end

  // Pair words into beats with burst boundaries
  assign final_word = (words_left_q == 11'd1);
  assign beat_bytes = (bytes_left_q < MPDU_LEN_W'(16)) ? 5'(bytes_left_q) : 5'd16;
  assign burst_end  = (burst_left_q == 5'd1);
  assign beat_push  = (state_q == DRAIN_DATA) && take_word && (half_q || final_word);

  assign w_in.data  = half_q ? {stg_dma_rx_data, low_q} : {64'd0, stg_dma_rx_data};
  assign w_in.strb  = AXI_STRB_W'((32'd1 << beat_bytes) - 1);
  assign w_in.last  = burst_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_left_q <= '0;
      bytes_left_q <= '0;
      burst_left_q <= '0;
      beats_left_q <= '0;
      half_q <= 1'b0;
      ecc_sticky_q <= 1'b0;
      data_slot_q <= '0;
    end else if (drain_rxbuf_ready) begin
      words_left_q <= 11'((32'(hdr.length) + 7) >> 3);
      bytes_left_q <= hdr.length;
      beats_left_q <= 11'((32'(hdr.length) + 15) >> 4);
      burst_left_q <= ((32'(hdr.length) + 15) >> 4) < (16 - 32'(rxbuf_drain_addr[7:4]))
                      ? 5'((32'(hdr.length) + 15) >> 4) : 5'(16 - 32'(rxbuf_drain_addr[7:4]));
      half_q <= 1'b0;
      ecc_sticky_q <= 1'b0;
      data_slot_q <= wr_ptr_q[PTR_W-1:0];
    end else if ((state_q == DRAIN_DATA) && take_word) begin
      words_left_q <= words_left_q - 1'b1;
      half_q <= !half_q;
      ecc_sticky_q <= ecc_sticky_q || stg_dma_rx_error;
      if (beat_push) begin
        half_q <= 1'b0;
        bytes_left_q <= bytes_left_q - MPDU_LEN_W'(beat_bytes);
        beats_left_q <= beats_left_q - 1'b1;
        burst_left_q <= burst_end ? ((beats_left_q - 1'b1 < 11'd16) ? 5'(beats_left_q - 1'b1) : 5'd16)
                                  : burst_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == DRAIN_DATA) && take_word && !half_q) begin
      low_q <= stg_dma_rx_data;
    end
  end

  clm_fifo #(
      .WIDTH($bits(axi_w_t)),
      .DEPTH(W_DEPTH)
  ) u_w (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_push),
      .in_ready(w_in_ready),
      .in_data(w_in),
      .out_valid(drain_axi_w_valid),
      .out_ready(axi_drain_w_ready),
      .out_data(drain_axi_w),
      .count(w_count)
  );

  // Issue write bursts, each inside one 256-octet block
  assign aw_entry = pend_q[aw_ptr_q[PTR_W-1:0]];
  assign aw_skip = (aw_ptr_q != wr_ptr_q) && !aw_loaded_q && (aw_entry.bursts == '0);
  assign aw_to_boundary = 9'd256 - 9'(aw_addr_q[7:0]);
  assign aw_bytes = (aw_remaining_q < (MPDU_LEN_W + 1)'(aw_to_boundary)) ? 9'(aw_remaining_q) : aw_to_boundary;
  assign drain_axi_aw_valid = aw_loaded_q;
  assign drain_axi_aw_addr = aw_addr_q;
  assign drain_axi_aw_len = 8'(((32'(aw_bytes) + 15) >> 4) - 1);
  assign aw_take = drain_axi_aw_valid && axi_drain_aw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ptr_q <= '0;
      aw_loaded_q <= 1'b0;
      aw_addr_q <= '0;
      aw_remaining_q <= '0;
    end else if (!aw_loaded_q) begin
      if (aw_skip) begin
        aw_ptr_q <= aw_ptr_q + 1'b1;
      end else if (aw_ptr_q != wr_ptr_q) begin
        aw_loaded_q <= 1'b1;
        aw_addr_q <= aw_entry.addr;
        aw_remaining_q <= (MPDU_LEN_W + 1)'(aw_entry.hdr.length);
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
      .in_valid(axi_drain_b_valid),
      .in_ready(b_in_ready),
      .in_data(axi_drain_b_error),
      .out_valid(b_valid),
      .out_ready(b_pop),
      .out_data(b_error),
      .count(b_count)
  );

  // Match responses to MPDUs in order
  assign bd_entry = pend_q[bd_ptr_q[PTR_W-1:0]];
  assign b_pop = (bd_ptr_q != wr_ptr_q) && (bd_entry.bursts != '0) && b_valid;
  assign bd_done = (bd_ptr_q != wr_ptr_q)
                   && ((bd_entry.bursts == '0) || (b_pop && (bd_seen_q + 1'b1 == bd_entry.bursts)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_ptr_q   <= '0;
      bd_seen_q  <= '0;
      bd_error_q <= 1'b0;
    end else if (bd_done) begin
      bd_ptr_q   <= bd_ptr_q + 1'b1;
      bd_seen_q  <= '0;
      bd_error_q <= 1'b0;
    end else if (b_pop) begin
      bd_seen_q  <= bd_seen_q + 1'b1;
      bd_error_q <= bd_error_q || b_error;
    end
  end

  // Flags written after the header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_q <= '0;
      write_error_q <= '0;
    end else begin
      if ((state_q == DRAIN_DATA) && take_word && final_word) begin
        ecc_q[data_slot_q] <= ecc_sticky_q || stg_dma_rx_error;
      end else if (drain_rxbuf_ready) begin
        ecc_q[wr_ptr_q[PTR_W-1:0]] <= stg_dma_rx_error;
      end
      if (bd_done) begin
        write_error_q[bd_ptr_q[PTR_W-1:0]] <= bd_error_q || (b_pop && b_error);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (drain_rxbuf_ready) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  // Retire finished MPDUs in order
  assign rd_slot  = rd_ptr_q[PTR_W-1:0];
  assign rd_entry = pend_q[rd_slot];
  assign rd_ready = (rd_ptr_q != bd_ptr_q);

  always_comb begin
    if (rd_entry.too_long) begin
      rd_status = RXS_TOO_LONG;
    end else if (write_error_q[rd_slot]) begin
      rd_status = RXS_WRITE_ERR;
    end else if (ecc_q[rd_slot]) begin
      rd_status = RXS_ECC;
    end else begin
      rd_status = RXS_OK;
    end
  end

  assign drain_rxcpl_valid = rd_ready && !rd_entry.hdr.in_session;
  assign retire = rd_ready && (rd_entry.hdr.in_session || rxcpl_drain_ready);

  always_comb begin
    drain_rxcpl = '0;
    drain_rxcpl.tsf_low = rd_entry.info.tsf_low;
    drain_rxcpl.rate = rd_entry.info.rate;
    drain_rxcpl.rssi = rd_entry.hdr.rssi;
    drain_rxcpl.sn = rd_entry.hdr.sn;
    drain_rxcpl.tid = rd_entry.hdr.tid;
    drain_rxcpl.station = rd_entry.hdr.station;
    drain_rxcpl.status = rd_status;
    drain_rxcpl.length = body_length(rd_entry.hdr.length);
    drain_rxcpl.buf_index = rd_entry.buf_index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      dma_ror_result_valid <= 1'b0;
      drain_top_error <= 1'b0;
    end else begin
      if (retire) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      dma_ror_result_valid <= retire && rd_entry.hdr.in_session;
      drain_top_error <= retire && write_error_q[rd_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (retire) begin
      dma_ror_result.session <= rd_entry.hdr.session;
      dma_ror_result.sn <= rd_entry.hdr.sn;
      dma_ror_result.buf_index <= rd_entry.buf_index;
      dma_ror_result.length <= body_length(rd_entry.hdr.length);
      dma_ror_result.status <= rd_status;
      dma_ror_result.session_gen <= rd_entry.hdr.session_gen;
    end
  end

endmodule
