// Host DMA transmit buffer reads

module clm_dma_data_rd
  import clm_pkg::*;
#(
    parameter int unsigned LAND_DEPTH = 128
) (
    input logic clk,
    input logic rst_n,

    // Buffer requests from the aggregator
    input  logic      agg_dma_data_req_valid,
    output logic      dma_agg_data_req_ready,
    input  data_req_t agg_dma_data_req,

    // Read address toward the AXI port
    output logic                  data_axi_ar_valid,
    input  logic                  axi_data_ar_ready,
    output logic [AXI_ADDR_W-1:0] data_axi_ar_addr,
    output logic [           7:0] data_axi_ar_len,

    // Read data of this client
    input logic   axi_data_r_valid,
    input axi_r_t axi_data_r,

    // Buffer data toward the aggregator
    output logic      dma_agg_data_valid,
    input  logic      agg_dma_data_ready,
    output data_rsp_t dma_agg_data,

    // Error event, one per failing request
    output logic data_top_error
);

  localparam int unsigned INFO_DEPTH = 32;
  localparam int unsigned LAND_W = AXI_DATA_W + 2;
  localparam int unsigned BYTES_W = $clog2(AXI_STRB_W);

  // Realignment of one request
  typedef struct packed {
    logic [DATA_TAG_W-1:0] tag;
    logic [BYTES_W-1:0]    offset;
    logic [12:0]           beats;
    logic [11:0]           words;
    logic [4:0]            last_bytes;
  } info_t;

  info_t                        info_in;
  logic                         info_in_ready;
  logic                         info_valid;
  info_t                        info;
  logic                         info_pop;
  logic  [$clog2(INFO_DEPTH):0] info_count;

  logic                         active_q;
  logic  [      AXI_ADDR_W-1:0] addr_q;
  logic  [                16:0] remaining_q;
  logic                         start;
  logic  [                 8:0] to_boundary;
  logic  [                 8:0] burst_bytes;
  logic  [                 7:0] last_offset;
  logic  [                 4:0] burst_beats;
  logic                         burst_take;

  logic  [$clog2(LAND_DEPTH):0] land_space;
  logic                         land_valid;
  logic                         land_pop;
  logic  [          LAND_W-1:0] land_data;
  logic  [      AXI_DATA_W-1:0] beat;
  logic                         beat_error;

  logic                         loaded_q;
  logic  [                12:0] beats_left_q;
  logic  [                11:0] words_left_q;
  logic                         hold_valid_q;
  logic  [      AXI_DATA_W-1:0] hold_q;
  logic                         error_q;
  logic                         out_free;
  logic                         fill;
  logic                         emit;
  logic                         flush;
  logic                         first_beat;
  logic  [    2*AXI_DATA_W-1:0] pair;
  logic  [      AXI_DATA_W-1:0] word;
  logic                         word_error;
  logic  [                 4:0] word_bytes;
  logic  [      AXI_DATA_W-1:0] word_masked;

  // Start a request when its realignment record fits
  assign start = !active_q && agg_dma_data_req_valid && info_in_ready;
  assign dma_agg_data_req_ready = start;

  assign info_in = '{
          tag: agg_dma_data_req.tag,
          offset: agg_dma_data_req.addr[BYTES_W-1:0],
          beats:
          13'(
          (17'(agg_dma_data_req.addr[BYTES_W-1:0]) + 17'(agg_dma_data_req.len) - 17'd1) >> BYTES_W
          ) + 13'd1,
          words: 12'((17'(agg_dma_data_req.len) + 17'd15) >> BYTES_W),
          last_bytes:
          (
          agg_dma_data_req.len[BYTES_W-1:0] == '0
          ) ?
          5'd16
          : 5'(
          agg_dma_data_req.len[BYTES_W-1:0]
          )
      };

  clm_fifo #(
      .WIDTH($bits(info_t)),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(start),
      .in_ready(info_in_ready),
      .in_data(info_in),
      .out_valid(info_valid),
      .out_ready(info_pop),
      .out_data(info),
      .count(info_count)
  );

  // Cut the buffer at 256-octet boundaries, which never cross 4 KB
  assign to_boundary = 9'd256 - 9'(addr_q[7:0]);
  assign burst_bytes = (remaining_q < 17'(to_boundary)) ? 9'(remaining_q) : to_boundary;
  assign last_offset = 8'(9'(addr_q[7:0]) + burst_bytes - 9'd1);
  assign burst_beats = 5'(last_offset[7:4]) - 5'(addr_q[7:4]) + 5'd1;

  assign data_axi_ar_valid = active_q && (32'(land_space) >= 32'(burst_beats));
  assign data_axi_ar_addr = {addr_q[AXI_ADDR_W-1:BYTES_W], {BYTES_W{1'b0}}};
  assign data_axi_ar_len = 8'(burst_beats - 5'd1);
  assign burst_take = data_axi_ar_valid && axi_data_ar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
    end else if (burst_take && (remaining_q == 17'(burst_bytes))) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      addr_q <= agg_dma_data_req.addr;
      remaining_q <= 17'(agg_dma_data_req.len);
    end else if (burst_take) begin
      addr_q <= addr_q + AXI_ADDR_W'(burst_bytes);
      remaining_q <= remaining_q - 17'(burst_bytes);
    end
  end

  // Land read beats
  clm_dma_land #(
      .WIDTH(LAND_W),
      .DEPTH(LAND_DEPTH)
  ) u_land (
      .clk(clk),
      .rst_n(rst_n),
      .reserve_valid(burst_take),
      .reserve_beats(burst_beats),
      .space(land_space),
      .push_valid(axi_data_r_valid),
      .push_data({axi_data_r.resp, axi_data_r.data}),
      .out_valid(land_valid),
      .out_ready(land_pop),
      .out_data(land_data)
  );

  assign beat = land_data[AXI_DATA_W-1:0];
  assign beat_error = land_data[AXI_DATA_W+1];

  // Realign beats so that each word starts at octet 0
  assign out_free = !dma_agg_data_valid || agg_dma_data_ready;
  assign first_beat = (info.offset != '0) && !hold_valid_q;
  assign fill = loaded_q && land_valid && first_beat;
  assign emit = loaded_q && out_free && !first_beat && (land_valid || (beats_left_q == '0));
  assign flush = emit && (beats_left_q == '0);
  assign land_pop = fill || (emit && !flush);
  assign info_pop = emit && (words_left_q == 12'd1);

  assign pair = flush ? {{AXI_DATA_W{1'b0}}, hold_q} : {beat, hold_q};
  assign word = (info.offset == '0) ? beat : AXI_DATA_W'(pair >> (8 * 32'(info.offset)));
  assign word_error = error_q || (!flush && beat_error);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
      hold_valid_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      if (!loaded_q) begin
        loaded_q <= info_valid;
        hold_valid_q <= 1'b0;
        error_q <= 1'b0;
      end else if (info_pop) begin
        loaded_q <= 1'b0;
      end else begin
        if (land_pop) begin
          hold_valid_q <= 1'b1;
          error_q <= error_q || beat_error;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left_q <= '0;
      words_left_q <= '0;
    end else if (!loaded_q) begin
      beats_left_q <= info.beats;
      words_left_q <= info.words;
    end else begin
      if (land_pop) begin
        beats_left_q <= beats_left_q - 1'b1;
      end
      if (emit) begin
        words_left_q <= words_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (land_pop) begin
      hold_q <= beat;
    end
  end


  // Data output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_agg_data_valid <= 1'b0;
      data_top_error <= 1'b0;
    end else begin
      if (out_free) begin
        dma_agg_data_valid <= emit;
      end
      data_top_error <= info_pop && word_error;
    end
  end

  // Zero the octets of the last word past the buffer end
  always_comb begin
    word_bytes = (words_left_q == 12'd1) ? info.last_bytes : 5'd16;
    for (int j = 0; j < AXI_STRB_W; j++) begin
      word_masked[8*j+:8] = (5'(j) < word_bytes) ? word[8*j+:8] : 8'h00;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      dma_agg_data.data  <= word_masked;
      dma_agg_data.bytes <= word_bytes;
      dma_agg_data.tag   <= info.tag;
      dma_agg_data.error <= word_error;
      dma_agg_data.last  <= (words_left_q == 12'd1);
    end
  end

endmodule
