// Host DMA AXI4 manager port

module clm_dma_axi
  import clm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read clients: descriptors, transmit data, receive buffer ring
    input  logic   [2:0]                 client_axi_ar_valid,
    output logic   [2:0]                 axi_client_ar_ready,
    input  logic   [2:0][AXI_ADDR_W-1:0] client_axi_ar_addr,
    input  logic   [2:0][           7:0] client_axi_ar_len,
    output logic   [2:0]                 axi_client_r_valid,
    output axi_r_t                       axi_client_r,

    // Write clients: receive data, transmit and receive completions
    input  logic   [2:0]                 client_axi_aw_valid,
    output logic   [2:0]                 axi_client_aw_ready,
    input  logic   [2:0][AXI_ADDR_W-1:0] client_axi_aw_addr,
    input  logic   [2:0][           7:0] client_axi_aw_len,
    input  logic   [2:0]                 client_axi_w_valid,
    output logic   [2:0]                 axi_client_w_ready,
    input  axi_w_t [2:0]                 client_axi_w,
    output logic   [2:0]                 axi_client_b_valid,
    output logic                         axi_client_b_error,

    // AXI4 manager
    output logic    mac_mem_aw_valid,
    output axi_ax_t mac_mem_aw,
    input  logic    mem_mac_aw_ready,
    output logic    mac_mem_w_valid,
    output axi_w_t  mac_mem_w,
    input  logic    mem_mac_w_ready,
    input  logic    mem_mac_b_valid,
    input  axi_b_t  mem_mac_b,
    output logic    mac_mem_b_ready,
    output logic    mac_mem_ar_valid,
    output axi_ax_t mac_mem_ar,
    input  logic    mem_mac_ar_ready,
    input  logic    mem_mac_r_valid,
    input  axi_r_t  mem_mac_r,
    output logic    mac_mem_r_ready,

    // Reads in flight, for the checker
    output logic [5:0] axi_top_reads
);

  localparam int unsigned READS_MAX = 32;
  localparam int unsigned ORDER_DEPTH = 4;
  localparam logic [2:0] AXI_SIZE_16 = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'd1;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  localparam logic [2:0][AXI_ID_W-1:0] READ_ID = {AXI_ID_RX_RING, AXI_ID_TX_DATA, AXI_ID_DESC};
  localparam logic [2:0][AXI_ID_W-1:0] WRITE_ID = {AXI_ID_RX_CPL, AXI_ID_TX_CPL, AXI_ID_RX_DATA};

  logic                         open_q;
  logic [                  5:0] reads_q;
  logic                         ar_free;
  logic                         ar_load;
  logic [                  2:0] ar_grant;
  logic [                  1:0] ar_client;
  logic                         r_last;

  logic                         aw_free;
  logic                         aw_load;
  logic [                  2:0] aw_grant;
  logic [                  1:0] aw_client;
  logic                         order_in_ready;
  logic                         order_valid;
  logic [                  1:0] order_client;
  logic                         order_pop;
  logic [$clog2(ORDER_DEPTH):0] order_count;

  // Open the port in the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // Pick a read client in turn
  clm_arb_rr #(
      .N(3)
  ) u_ar_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(client_axi_ar_valid),
      .grant(ar_grant),
      .accept(ar_load)
  );

  assign ar_free = !mac_mem_ar_valid || mem_mac_ar_ready;
  assign ar_load = open_q && ar_free && (client_axi_ar_valid != '0) && (32'(reads_q) < READS_MAX);
  assign axi_client_ar_ready = ar_load ? ar_grant : '0;
  assign ar_client = ar_grant[1] ? 2'd1 : (ar_grant[2] ? 2'd2 : 2'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_mem_ar_valid <= 1'b0;
      mac_mem_ar <= '0;
    end else if (ar_free) begin
      mac_mem_ar_valid <= ar_load;
      if (ar_load) begin
        mac_mem_ar.id <= READ_ID[ar_client];
        mac_mem_ar.addr <= client_axi_ar_addr[ar_client];
        mac_mem_ar.len <= client_axi_ar_len[ar_client];
        mac_mem_ar.size <= AXI_SIZE_16;
        mac_mem_ar.burst <= AXI_BURST_INCR;
        mac_mem_ar.cache <= AXI_CACHE_MODIFIABLE;
        mac_mem_ar.prot <= '0;
      end
    end
  end

  // Count reads from issue to their last beat
  assign r_last = mem_mac_r_valid && mac_mem_r_ready && mem_mac_r.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else if (ar_load || r_last) begin
      reads_q <= reads_q + 6'(ar_load) - 6'(r_last);
    end
  end

  assign axi_top_reads = reads_q;

  // Route read beats by ID into space reserved at issue
  assign mac_mem_r_ready = open_q;
  assign axi_client_r = mem_mac_r;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      axi_client_r_valid[i] = mem_mac_r_valid && mac_mem_r_ready && (mem_mac_r.id == READ_ID[i]);
    end
  end

  // Pick a write client in turn
  clm_arb_rr #(
      .N(3)
  ) u_aw_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(client_axi_aw_valid),
      .grant(aw_grant),
      .accept(aw_load)
  );

  assign aw_free = !mac_mem_aw_valid || mem_mac_aw_ready;
  assign aw_load = open_q && aw_free && (client_axi_aw_valid != '0) && order_in_ready;
  assign axi_client_aw_ready = aw_load ? aw_grant : '0;
  assign aw_client = aw_grant[1] ? 2'd1 : (aw_grant[2] ? 2'd2 : 2'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_mem_aw_valid <= 1'b0;
      mac_mem_aw <= '0;
    end else if (aw_free) begin
      mac_mem_aw_valid <= aw_load;
      if (aw_load) begin
        mac_mem_aw.id <= WRITE_ID[aw_client];
        mac_mem_aw.addr <= client_axi_aw_addr[aw_client];
        mac_mem_aw.len <= client_axi_aw_len[aw_client];
        mac_mem_aw.size <= AXI_SIZE_16;
        mac_mem_aw.burst <= AXI_BURST_INCR;
        mac_mem_aw.cache <= AXI_CACHE_MODIFIABLE;
        mac_mem_aw.prot <= '0;
      end
    end
  end

  // Send write data in address order
  clm_fifo #(
      .WIDTH(2),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_load),
      .in_ready(order_in_ready),
      .in_data(aw_client),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data(order_client),
      .count(order_count)
  );

  assign mac_mem_w_valid = order_valid && client_axi_w_valid[order_client];
  assign mac_mem_w = client_axi_w[order_client];
  assign order_pop = mac_mem_w_valid && mem_mac_w_ready && mac_mem_w.last;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      axi_client_w_ready[i] = order_valid && (order_client == 2'(i)) && mem_mac_w_ready;
    end
  end

  // Route write responses by ID
  assign mac_mem_b_ready = open_q;
  assign axi_client_b_error = (mem_mac_b.resp == AXI_RESP_SLVERR) || (mem_mac_b.resp == AXI_RESP_DECERR);

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      axi_client_b_valid[i] = mem_mac_b_valid && mac_mem_b_ready && (mem_mac_b.id == WRITE_ID[i]);
    end
  end

endmodule
