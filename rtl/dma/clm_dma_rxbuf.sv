// Host DMA receive buffer ring

module clm_dma_rxbuf
  import clm_pkg::*;
#(
    parameter int unsigned FREE_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    // Ring set-up and doorbell
    input  logic                            top_rxbuf_setup_valid,
    input  ring_entry_t                     top_rxbuf_setup,
    input  logic                            top_rxbuf_doorbell_valid,
    input  logic         [RING_INDEX_W-1:0] top_rxbuf_doorbell_index,
    output dma_ring_rd_t                    rxbuf_top_state,

    // Read address toward the AXI port
    output logic                  rxbuf_axi_ar_valid,
    input  logic                  axi_rxbuf_ar_ready,
    output logic [AXI_ADDR_W-1:0] rxbuf_axi_ar_addr,
    output logic [           7:0] rxbuf_axi_ar_len,

    // Read data of this client
    input logic   axi_rxbuf_r_valid,
    input axi_r_t axi_rxbuf_r,

    // Buffer count toward the deaggregator
    output logic dma_dag_buf_avail,
    input  logic dag_dma_buf_take,
    input  logic dag_dma_buf_return,

    // Free buffers toward the drain
    output logic                  rxbuf_drain_valid,
    input  logic                  drain_rxbuf_ready,
    output logic [AXI_ADDR_W-1:0] rxbuf_drain_addr,
    output logic [          15:0] rxbuf_drain_index,

    // Completions of entries whose read failed
    output logic    rxbuf_cpl_valid,
    input  logic    cpl_rxbuf_ready,
    output rx_cpl_t rxbuf_cpl,

    // Error event
    output logic rxbuf_top_error
);

  localparam int unsigned COUNT_W = $clog2(FREE_DEPTH) + 1;
  localparam int unsigned FREE_W = COUNT_W + 1;
  localparam int unsigned ENTRY_W = 1 + AXI_ADDR_W + 16;

  ring_entry_t                      ring_q;
  logic          [RING_INDEX_W-1:0] producer_q;
  logic          [RING_INDEX_W-1:0] fetch_q;
  logic          [RING_INDEX_W-1:0] land_q;
  logic          [RING_INDEX_W-1:0] consumer_q;
  logic          [RING_INDEX_W-1:0] avail;
  logic          [             4:0] to_boundary;
  logic          [             4:0] burst_count;
  logic          [RING_INDEX_W-1:0] mask;
  logic                             burst_take;

  logic                             restart;
  logic          [     COUNT_W-1:0] used_q;
  logic          [     COUNT_W-1:0] used_next;
  logic          [     COUNT_W-1:0] good_q;
  logic signed   [      FREE_W-1:0] free_q;
  logic          [     COUNT_W-1:0] stale_beats_q;
  logic          [     COUNT_W-1:0] discard_q;
  logic          [     COUNT_W-1:0] fifo_count_next;
  logic                             land_stale;
  logic                             land_live;
  logic                             head_live;
  logic                             discard_pop;
  logic                             drain_pop;
  rx_buf_entry_t                    landed;
  logic                             land_ok;
  logic                             land_bad;
  logic                             fifo_in_ready;
  logic                             pop;
  logic                             head_valid;
  logic                             head_bad;
  logic          [     ENTRY_W-1:0] fifo_in;
  logic          [     ENTRY_W-1:0] fifo_out;
  logic          [     COUNT_W-1:0] fifo_count;

  // Ring state
  assign mask = RING_INDEX_W'((32'd1 << ring_q.size_exp) - 1);
  assign restart = top_rxbuf_setup_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= '0;
      producer_q <= '0;
      fetch_q <= '0;
      land_q <= '0;
      consumer_q <= '0;
    end else begin
      if (restart) begin
        ring_q <= top_rxbuf_setup;
        fetch_q <= '0;
        land_q <= '0;
        // Keep the indices of a disabled ring readable, so the host can tell
        // the buffers the drain took from those it discarded
        if (top_rxbuf_setup.valid) begin
          producer_q <= '0;
          consumer_q <= '0;
        end
      end else begin
        if (top_rxbuf_doorbell_valid) begin
          producer_q <= top_rxbuf_doorbell_index;
        end
        if (burst_take) begin
          fetch_q <= fetch_q + RING_INDEX_W'(burst_count);
        end
        if (land_live) begin
          land_q <= land_q + 1'b1;
        end
        if (pop && head_live) begin
          consumer_q <= consumer_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    rxbuf_top_state = '0;
    rxbuf_top_state.ring = ring_q;
    rxbuf_top_state.host_index = producer_q;
    rxbuf_top_state.hw_index = consumer_q;
  end

  // Read up to 16 entries, never past a 256-octet boundary or the ring end
  assign avail = producer_q - fetch_q;
  assign to_boundary = 5'd16 - 5'(fetch_q[3:0]);
  assign burst_count = (avail < RING_INDEX_W'(to_boundary)) ? 5'(avail) : to_boundary;

  assign rxbuf_axi_ar_valid = ring_q.valid && (avail != '0)
                              && (32'(burst_count) <= FREE_DEPTH - 32'(used_q));
  assign rxbuf_axi_ar_addr = ring_q.base + {(AXI_ADDR_W - 4)'(fetch_q & mask), 4'd0};
  assign rxbuf_axi_ar_len = 8'(burst_count - 5'd1);
  assign burst_take = rxbuf_axi_ar_valid && axi_rxbuf_ar_ready;

  // Drop entries of reads issued before the last ring write
  assign land_stale = axi_rxbuf_r_valid && (stale_beats_q != '0);
  assign land_live = axi_rxbuf_r_valid && (stale_beats_q == '0);

  // Keep entries in ring order. A failed entry keeps its slot number, so its
  // completion can name the slot in place of the buffer.
  assign landed = rx_buf_entry_t'(axi_rxbuf_r.data);
  assign land_ok = land_live && (axi_rxbuf_r.resp == AXI_RESP_OKAY);
  assign land_bad = land_live && (axi_rxbuf_r.resp != AXI_RESP_OKAY);
  assign fifo_in = land_bad ? {1'b1, AXI_ADDR_W'(0), 16'(land_q & mask)}
                            : {1'b0, landed.addr_high[7:0], landed.addr_low[31:4], 4'd0,
                               landed.buf_index};

  clm_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FREE_DEPTH)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(land_live),
      .in_ready(fifo_in_ready),
      .in_data(fifo_in),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data(fifo_out),
      .count(fifo_count)
  );

  // Hand good entries to the drain and complete failed ones. Entries left
  // from before a ring write are popped unseen.
  assign head_bad = fifo_out[ENTRY_W-1];
  assign head_live = (discard_q == '0);
  assign discard_pop = head_valid && !head_live;
  assign rxbuf_drain_valid = head_valid && head_live && !head_bad;
  assign rxbuf_drain_addr = fifo_out[ENTRY_W-2:16];
  assign rxbuf_drain_index = fifo_out[15:0];
  assign rxbuf_cpl_valid = head_valid && head_live && head_bad;
  assign drain_pop = rxbuf_drain_valid && drain_rxbuf_ready;
  assign pop = drain_pop || (rxbuf_cpl_valid && cpl_rxbuf_ready) || discard_pop;

  always_comb begin
    rxbuf_cpl = '0;
    rxbuf_cpl.buf_index = fifo_out[15:0];
    rxbuf_cpl.status = RXS_RING_ERR;
  end

  // Count reserved slots, in flight or landed
  assign used_next = used_q + (burst_take ? COUNT_W'(burst_count) : '0) - COUNT_W'(pop) -
                     COUNT_W'(land_stale);
  assign fifo_count_next = fifo_count + COUNT_W'(land_live) - COUNT_W'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      good_q <= '0;
      rxbuf_top_error <= 1'b0;
    end else begin
      used_q <= used_next;
      good_q <= restart ? '0 : good_q + COUNT_W'(land_ok) - COUNT_W'(drain_pop);
      rxbuf_top_error <= land_bad;
    end
  end

  // Mark what the ring write leaves behind. Reads already issued still land
  // in order ahead of any read of the new ring.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_beats_q <= '0;
      discard_q <= '0;
    end else if (restart) begin
      stale_beats_q <= used_next - fifo_count_next;
      discard_q <= fifo_count_next;
    end else begin
      stale_beats_q <= stale_beats_q - COUNT_W'(land_stale);
      discard_q <= discard_q - COUNT_W'(discard_pop);
    end
  end

  // Count buffers free for the deaggregator. A ring write takes away the
  // fetched ones, so MPDUs reserved before it may leave the count below zero
  // until buffers of the new ring land.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '0;
    end else begin
      free_q <= free_q + FREE_W'(land_ok) + FREE_W'(dag_dma_buf_return) -
                FREE_W'(dag_dma_buf_take) -
                (restart ? FREE_W'(good_q + COUNT_W'(land_ok) - COUNT_W'(drain_pop)) : '0);
    end
  end

  assign dma_dag_buf_avail = (free_q > 0);

endmodule
