// Host DMA descriptor reads

module clm_dma_desc_rd
  import clm_pkg::*;
#(
    parameter int unsigned LAND_DEPTH = 64
) (
    input logic clk,
    input logic rst_n,

    // Jobs from the ring table
    input  logic                    ring_desc_job_valid,
    input  logic [      RING_W-1:0] ring_desc_job_ring,
    input  logic [RING_INDEX_W-1:0] ring_desc_job_index,
    input  logic [             3:0] ring_desc_job_count,
    input  logic [  AXI_ADDR_W-1:9] ring_desc_job_base,
    input  logic [             3:0] ring_desc_job_size_exp,
    output logic [             3:0] desc_ring_job_count,

    // Read address toward the AXI port
    output logic                  desc_axi_ar_valid,
    input  logic                  axi_desc_ar_ready,
    output logic [AXI_ADDR_W-1:0] desc_axi_ar_addr,
    output logic [           7:0] desc_axi_ar_len,

    // Read data of this client
    input logic   axi_desc_r_valid,
    input axi_r_t axi_desc_r,

    // Descriptors toward the aggregator
    output logic      dma_agg_desc_valid,
    input  logic      agg_dma_desc_ready,
    output desc_rsp_t dma_agg_desc,

    // Error event
    output logic              desc_top_error,
    output logic [RING_W-1:0] desc_top_error_ring
);

  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned TAG_DEPTH = 8;
  localparam int unsigned DESC_BEATS = 2;
  localparam int unsigned LAND_W = AXI_DATA_W + 2;

  typedef struct packed {
    logic [RING_W-1:0]       ring;
    logic [RING_INDEX_W-1:0] index;
    logic [3:0]              count;
    logic [AXI_ADDR_W-1:9]   base;
    logic [3:0]              size_exp;
  } job_t;

  // One entry per burst, or per job that reads nothing. A job that finds its
  // ring empty, disabled or held still answers with one error beat, in order.
  typedef struct packed {
    logic [RING_W-1:0]       ring;
    logic [RING_INDEX_W-1:0] index;
    logic [3:0]              count;
    logic                    last;
    logic                    empty;
  } tag_t;

  job_t                        job_in;
  job_t                        job;
  logic                        job_valid;
  logic                        job_pop;
  logic [ $clog2(JOB_DEPTH):0] job_count;
  logic                        job_in_ready;

  logic                        second_q;
  logic [    RING_INDEX_W-1:0] mask;
  logic [    RING_INDEX_W-1:0] first_index;
  logic [                 3:0] first_count;
  logic [    RING_INDEX_W-1:0] burst_index;
  logic [                 3:0] burst_count;
  logic                        burst_last;
  logic                        split;
  logic [    RING_INDEX_W-1:0] slot_index;

  tag_t                        tag_in;
  logic                        tag_push;
  logic                        tag_in_ready;
  logic                        tag_valid;
  tag_t                        tag;
  logic                        tag_pop;
  logic [ $clog2(TAG_DEPTH):0] tag_count;

  logic [$clog2(LAND_DEPTH):0] land_space;
  logic                        land_valid;
  logic                        land_pop;
  logic [          LAND_W-1:0] land_data;
  logic                        land_error;

  logic                        half_q;
  logic [      AXI_DATA_W-1:0] low_q;
  logic                        low_error_q;
  logic [                 3:0] done_q;
  logic                        tag_error_q;
  logic                        out_free;
  logic                        out_load;
  logic                        desc_error;

  // Queue jobs
  assign job_in = '{
          ring: ring_desc_job_ring,
          index: ring_desc_job_index,
          count: ring_desc_job_count,
          base: ring_desc_job_base,
          size_exp: ring_desc_job_size_exp
      };

  clm_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ring_desc_job_valid),
      .in_ready(job_in_ready),
      .in_data(job_in),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data(job),
      .count(job_count)
  );

  assign desc_ring_job_count = 4'(job_count);

  // Split a job at a 16-descriptor boundary, which is also every 4 KB and wrap point
  assign mask = RING_INDEX_W'((32'd1 << job.size_exp) - 1);
  assign split = (5'(job.index[3:0]) + 5'(job.count)) > 5'd16;
  assign first_count = split ? 4'(5'd16 - 5'(job.index[3:0])) : job.count;
  assign first_index = job.index;
  assign burst_index = second_q ? job.index + RING_INDEX_W'(first_count) : first_index;
  assign burst_count = second_q ? job.count - first_count : first_count;
  assign burst_last = second_q || !split;

  // Request a burst once its landing space and tag slot are free
  assign desc_axi_ar_valid = job_valid && (job.count != '0) && tag_in_ready
                             && (32'(land_space) >= DESC_BEATS * 32'(burst_count));
  assign slot_index = burst_index & mask;
  assign desc_axi_ar_addr = {
    job.base + (AXI_ADDR_W - 9)'(slot_index[RING_INDEX_W-1:4]), slot_index[3:0], 5'd0
  };
  assign desc_axi_ar_len = 8'(DESC_BEATS * 32'(burst_count) - 1);

  assign tag_push = (desc_axi_ar_valid && axi_desc_ar_ready)
                    || (job_valid && (job.count == '0) && tag_in_ready);
  assign job_pop = tag_push && burst_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
    end else if (tag_push) begin
      second_q <= !burst_last;
    end
  end

  assign tag_in = '{
          ring: job.ring,
          index: burst_index,
          count: burst_count,
          last: burst_last,
          empty: (job.count == '0)
      };

  clm_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tag (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tag_push),
      .in_ready(tag_in_ready),
      .in_data(tag_in),
      .out_valid(tag_valid),
      .out_ready(tag_pop),
      .out_data(tag),
      .count(tag_count)
  );

  // Land read beats
  clm_dma_land #(
      .WIDTH(LAND_W),
      .DEPTH(LAND_DEPTH)
  ) u_land (
      .clk(clk),
      .rst_n(rst_n),
      .reserve_valid(desc_axi_ar_valid && axi_desc_ar_ready),
      .reserve_beats(5'(DESC_BEATS * 32'(burst_count))),
      .space(land_space),
      .push_valid(axi_desc_r_valid),
      .push_data({axi_desc_r.resp, axi_desc_r.data}),
      .out_valid(land_valid),
      .out_ready(land_pop),
      .out_data(land_data)
  );

  assign land_error = land_data[AXI_DATA_W+1];

  // Pair beats into descriptors
  assign out_free = !dma_agg_desc_valid || agg_dma_desc_ready;
  assign land_pop = land_valid && tag_valid && !tag.empty && (!half_q || out_free);
  assign desc_error = low_error_q || land_error;
  assign out_load = (land_pop && half_q) || (tag_valid && tag.empty && out_free);
  assign tag_pop = out_load && (tag.empty || (done_q + 1'b1 == tag.count));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q <= 1'b0;
      done_q <= '0;
      tag_error_q <= 1'b0;
    end else begin
      if (land_pop) begin
        half_q <= !half_q;
      end
      if (out_load) begin
        done_q <= tag_pop ? '0 : done_q + 1'b1;
      end
      if (tag_pop) begin
        tag_error_q <= 1'b0;
      end else if (land_pop && half_q && desc_error) begin
        tag_error_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (land_pop && !half_q) begin
      low_q <= land_data[AXI_DATA_W-1:0];
      low_error_q <= land_error;
    end
  end

  // Descriptor output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_agg_desc_valid <= 1'b0;
    end else if (out_free) begin
      dma_agg_desc_valid <= out_load;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      dma_agg_desc.txq.is_session <= (32'(tag.ring) >= AC_NUM);
      dma_agg_desc.txq.session <= (32'(tag.ring) >= AC_NUM) ? SESS_W'(tag.ring - RING_W'(AC_NUM))
                                                           : SESS_W'(tag.ring);
      dma_agg_desc.index <= tag.index + RING_INDEX_W'(done_q);
      dma_agg_desc.desc <= tag.empty ? '0 : tx_desc_t'({land_data[AXI_DATA_W-1:0], low_q});
      dma_agg_desc.error <= tag.empty || desc_error;
      dma_agg_desc.empty <= tag.empty;
      dma_agg_desc.last <= tag.last && tag_pop;
    end
  end

  // Report the first bad descriptor of a burst. The ring goes on, and the aggregator
  // completes the failed slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_top_error <= 1'b0;
    end else begin
      desc_top_error <= land_pop && half_q && desc_error && !tag_error_q;
    end
  end

  always_ff @(posedge clk) begin
    if (land_pop && half_q && desc_error && !tag_error_q) begin
      desc_top_error_ring <= tag.ring;
    end
  end

endmodule
