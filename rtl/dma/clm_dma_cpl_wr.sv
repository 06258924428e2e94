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

    // Events
    output logic cpl_top_written,
    output logic cpl_top_error
);

  localparam int unsigned FLIGHT_DEPTH = 4;
  localparam int unsigned SLOT_W = $clog2(FLIGHT_DEPTH);
  localparam int unsigned COUNT_W = SLOT_W + 1;

  // Completion held from its take until its write is answered
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [SIDE_W-1:0]     side;
  } held_t;

  ring_entry_t                    ring_q;
  logic                           halted_q;
  logic        [RING_INDEX_W-1:0] producer_q;
  logic        [RING_INDEX_W-1:0] producer_next;
  logic        [RING_INDEX_W-1:0] host_q;
  logic        [  AXI_ADDR_W-1:0] slot_addr_q;
  logic        [RING_INDEX_W-1:0] mask;
  logic        [  RING_INDEX_W:0] ring_size;
  logic        [  RING_INDEX_W:0] ring_used;
  logic                           ring_full;
  logic                           ring_room;
  logic                           phase;

  held_t                          held_q       [FLIGHT_DEPTH];
  held_t                          issue_entry;
  held_t                          answer_entry;
  logic        [     COUNT_W-1:0] head_q;
  logic        [     COUNT_W-1:0] issue_q;
  logic        [     COUNT_W-1:0] tail_q;
  logic        [     COUNT_W-1:0] absorb_q;
  logic        [     COUNT_W-1:0] held_count;
  logic        [     COUNT_W-1:0] waiting;
  logic        [     COUNT_W-1:0] in_flight;

  logic                           take;
  logic                           issue;
  logic                           answer;
  logic                           written;
  logic                           absorb;
  logic                           fail;
  logic                           stop;
  axi_w_t                         w_in;
  logic                           w_in_ready;
  logic        [             1:0] w_count;
  logic                           done_in_ready;
  logic        [     COUNT_W-1:0] done_count;

  // Ring state
  assign mask = RING_INDEX_W'((32'd1 << ring_q.size_exp) - 1);
  assign ring_size = (RING_INDEX_W + 1)'(32'd1 << ring_q.size_exp);
  assign ring_used = (RING_INDEX_W + 1)'(producer_q - host_q);
  assign ring_full = (ring_used >= ring_size);
  assign phase = !producer_q[ring_q.size_exp];
  assign producer_next = producer_q + 1'b1;

  // Count held completions: answered ones leave at the head, issued ones
  // pass the issue point, and the rest wait for an address
  assign held_count = tail_q - head_q;
  assign waiting = tail_q - issue_q;
  assign in_flight = issue_q - head_q;

  // Sort the responses. After a failure, the responses still due for the
  // writes issued behind it only count down, because the failed completion
  // and those behind it are written again after the restart.
  assign absorb = axi_cpl_b_valid && (absorb_q != '0);
  assign answer = axi_cpl_b_valid && (absorb_q == '0);
  assign fail = answer && axi_cpl_b_error;
  assign written = answer && !axi_cpl_b_error;

  // Stop in the cycle of the failing response, so no address follows it
  assign stop = halted_q || fail;

  // Take a completion while the ring has a slot for it and every one held before it
  assign ring_room = ((ring_used + (RING_INDEX_W + 1)'(waiting)) < ring_size);
  assign take = src_cpl_valid && ring_q.valid && !stop && ring_room &&
                ((32'(held_count) + 32'(done_count)) < FLIGHT_DEPTH);
  assign cpl_src_ready = take;

  always_ff @(posedge clk) begin
    if (take) begin
      held_q[tail_q[SLOT_W-1:0]] <= '{data: src_cpl_data, side: src_cpl_side};
    end
  end

  // Offer the oldest waiting completion at the producer slot
  assign issue_entry = held_q[issue_q[SLOT_W-1:0]];
  assign cpl_axi_aw_valid = (waiting != '0) && ring_q.valid && !stop && !ring_full && w_in_ready;
  assign cpl_axi_aw_addr = slot_addr_q;
  assign issue = cpl_axi_aw_valid && axi_cpl_aw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= '0;
      producer_q <= '0;
      host_q <= '0;
      slot_addr_q <= '0;
    end else if (top_cpl_setup_valid) begin
      ring_q <= top_cpl_setup;
      producer_q <= '0;
      host_q <= '0;
      slot_addr_q <= top_cpl_setup.base;
    end else begin
      if (top_cpl_doorbell_valid) begin
        host_q <= top_cpl_doorbell_index;
      end
      if (issue) begin
        producer_q <= producer_next;
        slot_addr_q <= ring_q.base + {(AXI_ADDR_W - 4)'(producer_next & mask), 4'd0};
      end
    end
  end

  // Step the held completions. A failure keeps the head and puts it and the
  // writes issued behind it back to wait for the restart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= '0;
      issue_q  <= '0;
      tail_q   <= '0;
      absorb_q <= '0;
    end else begin
      if (take) begin
        tail_q <= tail_q + 1'b1;
      end
      if (written) begin
        head_q <= head_q + 1'b1;
      end
      if (fail) begin
        issue_q  <= head_q;
        absorb_q <= in_flight - 1'b1;
      end else begin
        if (issue) begin
          issue_q <= issue_q + 1'b1;
        end
        if (absorb) begin
          absorb_q <= absorb_q - 1'b1;
        end
      end
    end
  end

  // Halt at a failed write until the host writes the ring entry again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= 1'b0;
    end else if (top_cpl_setup_valid) begin
      halted_q <= 1'b0;
    end else if (fail) begin
      halted_q <= 1'b1;
    end
  end

  // Report the halt once no earlier write of the ring can still land
  always_comb begin
    cpl_top_state = '0;
    cpl_top_state.ring = ring_q;
    cpl_top_state.host_index = host_q;
    cpl_top_state.hw_index = producer_q;
    cpl_top_state.halted = halted_q && (absorb_q == '0);
  end

  // Queue the beat with its phase when the address is issued
  always_comb begin
    w_in.data = issue_entry.data;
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
      .in_valid(issue),
      .in_ready(w_in_ready),
      .in_data(w_in),
      .out_valid(cpl_axi_w_valid),
      .out_ready(axi_cpl_w_ready),
      .out_data(cpl_axi_w),
      .count(w_count)
  );

  // Pass written completions on in order
  assign answer_entry = held_q[head_q[SLOT_W-1:0]];

  clm_fifo #(
      .WIDTH(SIDE_W),
      .DEPTH(FLIGHT_DEPTH)
  ) u_done (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(written),
      .in_ready(done_in_ready),
      .in_data(answer_entry.side),
      .out_valid(cpl_src_done_valid),
      .out_ready(src_cpl_done_ready),
      .out_data(cpl_src_done_side),
      .count(done_count)
  );

  // Events on each response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_top_written <= 1'b0;
      cpl_top_error   <= 1'b0;
    end else begin
      cpl_top_written <= written;
      cpl_top_error   <= axi_cpl_b_valid && axi_cpl_b_error;
    end
  end

endmodule
