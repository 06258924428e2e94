// Interrupt status, mask and coalescing

module clm_regs_irq
  import clm_pkg::*;
  import clm_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register writes
    input logic                  top_irq_write_valid,
    input logic [REG_ADDR_W-1:0] top_irq_write_addr,
    input logic [     IRQ_W-1:0] top_irq_write_bits,
    input coalesce_t             top_irq_write_coal,

    // Events
    input logic [    DMA_EV_W-1:0] dma_reg_event,
    input logic [      RING_W-1:0] dma_reg_err_ring,
    input logic [CRY_REG_EV_W-1:0] cry_reg_event,
    input logic [STG_REG_EV_W-1:0] stg_reg_event,

    // Register values
    output logic      [ IRQ_W-1:0] irq_top_raw,
    output logic      [ IRQ_W-1:0] irq_top_mask,
    output logic      [RING_W-1:0] irq_top_err_ring,
    output logic                   irq_top_err_seen,
    output coalesce_t              irq_top_coal_tx,
    output coalesce_t              irq_top_coal_rx,

    // Interrupt
    output logic mac_host_irq
);

  logic      [ IRQ_W-1:0] raw_q;
  logic      [ IRQ_W-1:0] mask_q;
  logic      [ IRQ_W-1:0] set;
  logic      [ IRQ_W-1:0] clear;
  logic      [RING_W-1:0] err_ring_q;
  logic                   err_seen_q;
  coalesce_t              coal_tx_q;
  coalesce_t              coal_rx_q;
  logic                   tx_fire;
  logic                   rx_fire;
  logic                   ring_error;

  // Coalesce completions of each ring
  clm_regs_coalesce u_coal_tx (
      .clk(clk),
      .rst_n(rst_n),
      .top_coal_event(dma_reg_event[DMA_EV_TX_CPL]),
      .top_coal_count(coal_tx_q.count),
      .top_coal_timer_us(coal_tx_q.timer_us),
      .coal_top_fire(tx_fire)
  );

  clm_regs_coalesce u_coal_rx (
      .clk(clk),
      .rst_n(rst_n),
      .top_coal_event(dma_reg_event[DMA_EV_RX_CPL]),
      .top_coal_count(coal_rx_q.count),
      .top_coal_timer_us(coal_rx_q.timer_us),
      .coal_top_fire(rx_fire)
  );

  // Gather events
  assign ring_error = dma_reg_event[DMA_EV_DESC_ERR] || dma_reg_event[DMA_EV_RX_RING_ERR];

  always_comb begin
    set = '0;
    set[IRQ_TX_CPL] = tx_fire;
    set[IRQ_RX_CPL] = rx_fire;
    set[IRQ_DESC_ERR] = ring_error;
    set[IRQ_CPL_WR_ERR] = dma_reg_event[DMA_EV_CPL_WR_ERR];
    set[IRQ_MIC_FAIL] = cry_reg_event[CRY_REG_EV_MIC_FAIL];
    set[IRQ_ECC_UNCORR] = stg_reg_event[STG_REG_EV_ECC_UNCORR];
  end

  assign clear = (top_irq_write_valid && (top_irq_write_addr == ADDR_IRQ_STATUS)) ?
      top_irq_write_bits : '0;

  // Let a set win over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_q <= '0;
      mask_q <= '0;
      err_ring_q <= '0;
      err_seen_q <= 1'b0;
      coal_tx_q <= coalesce_t'({RESET_IRQ_COAL_TX[7:0], RESET_IRQ_COAL_TX[31:16]});
      coal_rx_q <= coalesce_t'({RESET_IRQ_COAL_RX[7:0], RESET_IRQ_COAL_RX[31:16]});
      mac_host_irq <= 1'b0;
    end else begin
      raw_q <= (raw_q & ~clear) | set;
      mac_host_irq <= |(raw_q & mask_q);
      if (top_irq_write_valid && (top_irq_write_addr == ADDR_IRQ_MASK)) begin
        mask_q <= top_irq_write_bits;
      end
      if (top_irq_write_valid && (top_irq_write_addr == ADDR_IRQ_COAL_TX)) begin
        coal_tx_q <= top_irq_write_coal;
      end
      if (top_irq_write_valid && (top_irq_write_addr == ADDR_IRQ_COAL_RX)) begin
        coal_rx_q <= top_irq_write_coal;
      end
      if (ring_error) begin
        err_ring_q <= dma_reg_err_ring;
        err_seen_q <= 1'b1;
      end
    end
  end

  assign irq_top_raw = raw_q;
  assign irq_top_mask = mask_q;
  assign irq_top_err_ring = err_ring_q;
  assign irq_top_err_seen = err_seen_q;
  assign irq_top_coal_tx = coal_tx_q;
  assign irq_top_coal_rx = coal_rx_q;

endmodule
