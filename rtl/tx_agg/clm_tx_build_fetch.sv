// Builder fetch ahead

module clm_tx_build_fetch
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
#(
    parameter int unsigned JOB_DEPTH  = 32,
    parameter int unsigned DESC_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    // Jobs from the plan buffers
    input  logic                        str_bld_job_valid,
    output logic                        bld_str_job_ready,
    input  ac_e                         str_bld_job_ac,
    input  logic     [PLAN_INDEX_W-1:0] str_bld_job_index,
    input  pln_rec_t                    str_bld_job_rec,
    input  pln_hdr_t                    str_bld_job_hdr,
    input  logic                        str_bld_job_skip,

    // MPDUs and descriptors toward the packer
    input  logic     bld_fetch_idle,
    output logic     fetch_bld_busy,
    output ac_e      fetch_bld_ac,
    output pln_hdr_t fetch_bld_hdr,
    output logic     fetch_bld_job_valid,
    input  logic     bld_fetch_job_ready,
    output bld_job_t fetch_bld_job,
    output logic     fetch_bld_desc_valid,
    input  logic     bld_fetch_desc_ready,
    output bld_desc_t fetch_bld_desc,
    output logic      fetch_bld_fate_valid,
    input  logic      bld_fetch_fate_ready,
    output logic      fetch_bld_fate_dropped,

    // Passed state of the MPDU whose buffer is next
    output logic [PLAN_INDEX_W-1:0] fetch_bld_buf_index,
    input  logic                    bld_fetch_buf_passed,

    // Descriptor reads and buffer requests
    output logic      bld_dma_desc_req_valid,
    input  logic      dma_bld_desc_req_ready,
    output desc_req_t bld_dma_desc_req,
    input  logic      dma_bld_desc_valid,
    input  desc_rsp_t dma_bld_desc,
    output logic      bld_dma_desc_hold,
    output logic      agg_dma_data_req_valid,
    input  logic      dma_agg_data_req_ready,
    output data_req_t agg_dma_data_req
);

  localparam int unsigned HOLD_CYCLES = 4;
  localparam int unsigned READ_DEPTH = 8;
  localparam int unsigned JOB_COUNT_W = $clog2(JOB_DEPTH) + 1;
  localparam int unsigned RESV_W = $clog2(DESC_DEPTH) + 2;
  localparam int unsigned FATE_DEPTH = 2 * DESC_DEPTH;

  typedef struct packed {
    logic [PLAN_INDEX_W-1:0] index;
    logic [AXI_ADDR_W-1:0]   addr;
    logic [15:0]             len;
  } buf_t;

  typedef struct packed {
    logic [PLAN_INDEX_W-1:0] index;
    logic [3:0]              descs;
  } land_job_t;

  // Category and plan in flight
  logic                              in_flight;
  ac_e                               ac_q;
  pln_hdr_t                          hdr_q;

  // Job intake
  logic                              job_take;
  logic                              job_same_ac;
  logic                              job_room;
  logic                              job_joinable;
  logic                              job_in_ready;
  logic     [  $clog2(JOB_DEPTH):0]  job_count;
  bld_job_t                          job_in;

  // Open descriptor read, grown while the next MPDU's descriptors follow on
  logic                              open_valid_q;
  queue_t                            open_txq_q;
  logic     [                  15:0] open_index_q;
  logic     [                   3:0] open_count_q;
  logic     [                   2:0] hold_q;
  logic                              issue_want;
  logic                              issue_q;
  logic                              issue;

  // Descriptor and buffer reservations
  logic     [            RESV_W-1:0] desc_resv_q;
  logic     [            RESV_W-1:0] data_resv_q;
  logic     [            RESV_W-1:0] job_descs;
  logic                              desc_pop;
  logic                              data_pop;

  // Landed descriptors
  logic                              desc_in_ready;
  logic     [  $clog2(DESC_DEPTH):0] desc_count;
  logic                              buf_in_ready;
  logic     [  $clog2(DESC_DEPTH):0] buf_count;
  logic                              land_valid;
  logic                              buf_valid;

  // MPDU of each landing descriptor
  logic                              land_job_push;
  logic                              land_job_in_ready;
  logic                              land_job_valid;
  land_job_t                         land_job_in;
  land_job_t                         land_job;
  logic                              land_job_pop;
  logic     [       JOB_COUNT_W-1:0] land_job_count;
  logic     [                   3:0] land_got_q;

  // Buffer requests sent or dropped, in order
  logic                              buf_head_valid;
  logic                              buf_pop;
  logic                              buf_drop;
  logic                              offered_q;
  logic                              fate_in_ready;
  logic     [  $clog2(FATE_DEPTH):0] fate_count;

  // Reads in flight, to fill out a read answered without descriptors
  logic                              read_in_ready;
  logic                              read_valid;
  logic     [                   3:0] read_count;
  logic     [$clog2(READ_DEPTH):0]   read_fifo_count;
  logic     [                   3:0] pad_q;
  logic                              pad_start;
  logic                              unused_fetch;
  buf_t                              buf_in;
  buf_t                              buf_out;
  logic     [        DATA_TAG_W-1:0] tag_q;
  bld_desc_t                         desc_in;

  // Hold MPDUs of one category at a time, so the plan buffers see one busy category
  assign in_flight = fetch_bld_busy || !bld_fetch_idle;
  assign job_same_ac = !in_flight || (str_bld_job_ac == ac_q);
  assign job_descs = str_bld_job_skip ? '0 : RESV_W'(str_bld_job_rec.descs);
  assign job_room = job_in_ready &&
                    (desc_resv_q + job_descs <= RESV_W'(DESC_DEPTH)) &&
                    (data_resv_q + job_descs <= RESV_W'(DESC_DEPTH));

  // Join a job to the open read when its descriptors follow on and the burst stays short
  assign job_joinable = open_valid_q && (open_txq_q == str_bld_job_hdr.info.txq) &&
                        (open_index_q + 16'(open_count_q) == str_bld_job_rec.desc_index) &&
                        (5'(open_count_q) + 5'(str_bld_job_rec.descs) <= 5'(MPDU_DESC_MAX));

  // Send the open read when it is full, when the next job cannot join it, or when no job
  // has come for a few cycles
  assign issue_want = open_valid_q &&
                      ((32'(open_count_q) == MPDU_DESC_MAX) ||
                       (32'(hold_q) == HOLD_CYCLES) ||
                       (str_bld_job_valid && !(job_joinable && job_same_ac && job_room &&
                                               !str_bld_job_skip)));
  assign bld_dma_desc_req_valid = (issue_want || issue_q) && read_in_ready;
  assign issue = bld_dma_desc_req_valid && dma_bld_desc_req_ready;
  always_comb begin
    bld_dma_desc_req = '0;
    bld_dma_desc_req.txq = open_txq_q;
    bld_dma_desc_req.index = open_index_q;
    bld_dma_desc_req.count = open_count_q;
    bld_dma_desc_req.refetch = 1'b1;
    bld_dma_desc_req.planned = 1'b1;
  end

  // Take a job while its category, queue room and descriptor room allow
  assign bld_str_job_ready = job_same_ac && job_room &&
                             (str_bld_job_skip || !open_valid_q ||
                              (job_joinable && !issue_want && !issue_q));
  assign job_take = str_bld_job_valid && bld_str_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ac_q <= AC_BK;
      hdr_q <= '0;
      open_valid_q <= 1'b0;
      open_txq_q <= '0;
      open_index_q <= '0;
      open_count_q <= '0;
      hold_q <= '0;
      issue_q <= 1'b0;
    end else begin
      // Keep asking once asked, as a job may leave the plan buffers' port
      issue_q <= bld_dma_desc_req_valid && !issue;

      if (job_take && !in_flight) begin
        ac_q  <= str_bld_job_ac;
        hdr_q <= str_bld_job_hdr;
      end

      // Open, grow or send the descriptor read
      if (job_take && !str_bld_job_skip) begin
        if (open_valid_q) begin
          open_count_q <= open_count_q + str_bld_job_rec.descs;
        end else begin
          open_valid_q <= 1'b1;
          open_txq_q   <= str_bld_job_hdr.info.txq;
          open_index_q <= str_bld_job_rec.desc_index;
          open_count_q <= str_bld_job_rec.descs;
        end
      end else if (issue) begin
        open_valid_q <= 1'b0;
      end

      // Count the cycles the open read waits without a job
      if (job_take || issue || !open_valid_q) begin
        hold_q <= '0;
      end else if (!str_bld_job_valid && (32'(hold_q) != HOLD_CYCLES)) begin
        hold_q <= hold_q + 1'b1;
      end
    end
  end

  // Queue jobs for the packer
  assign job_in = '{
          ac: str_bld_job_ac,
          index: str_bld_job_index,
          rec: str_bld_job_rec,
          skip: str_bld_job_skip
      };

  clm_fifo_ram #(
      .WIDTH($bits(bld_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_take),
      .in_ready (job_in_ready),
      .in_data  (job_in),
      .count    (job_count),
      .out_valid(fetch_bld_job_valid),
      .out_ready(bld_fetch_job_ready),
      .out_data (fetch_bld_job)
  );

  // Reserve room for every descriptor asked for, so that answers are never held
  assign desc_pop = fetch_bld_desc_valid && bld_fetch_desc_ready;
  assign data_pop = agg_dma_data_req_valid && dma_agg_data_req_ready;
  assign buf_pop  = data_pop || buf_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_resv_q <= '0;
      data_resv_q <= '0;
    end else begin
      desc_resv_q <= desc_resv_q + (job_take ? job_descs : '0) - RESV_W'(desc_pop);
      data_resv_q <= data_resv_q + (job_take ? job_descs : '0) - RESV_W'(buf_pop) -
                     RESV_W'(land_valid && desc_in.empty);
    end
  end

  // Keep the length of each read in flight
  clm_fifo #(
      .WIDTH(4),
      .DEPTH(READ_DEPTH)
  ) u_reads (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (read_in_ready),
      .in_data  (open_count_q),
      .out_valid(read_valid),
      .out_ready(dma_bld_desc_valid && dma_bld_desc.last && !bld_dma_desc_hold),
      .out_data (read_count),
      .count    (read_fifo_count)
  );

  // A read of a ring that is no longer valid is answered by one empty beat. Fill out the rest
  // of its descriptors as empty ones, holding the answers behind it meanwhile.
  assign pad_start = dma_bld_desc_valid && !bld_dma_desc_hold && dma_bld_desc.empty;
  assign bld_dma_desc_hold = (pad_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad_q <= '0;
    end else if (pad_start) begin
      pad_q <= read_count - 1'b1;
    end else if (pad_q != '0) begin
      pad_q <= pad_q - 1'b1;
    end
  end

  // Land descriptors for the packer
  assign land_valid = bld_dma_desc_hold || dma_bld_desc_valid;
  always_comb begin
    desc_in = '{desc: dma_bld_desc.desc, error: dma_bld_desc.error, empty: dma_bld_desc.empty};
    if (bld_dma_desc_hold) begin
      desc_in = '{desc: '0, error: 1'b1, empty: 1'b1};
    end
  end

  clm_fifo_ram #(
      .WIDTH($bits(bld_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_descs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (land_valid),
      .in_ready (desc_in_ready),
      .in_data  (desc_in),
      .count    (desc_count),
      .out_valid(fetch_bld_desc_valid),
      .out_ready(bld_fetch_desc_ready),
      .out_data (fetch_bld_desc)
  );

  // Ask for each buffer as soon as its descriptor is in, ahead of the packer. An empty
  // descriptor asks for nothing, and its reservation is given back at once.
  assign buf_valid = dma_bld_desc_valid && !bld_dma_desc_hold && !dma_bld_desc.empty;
  assign buf_in = '{
          index: land_job.index,
          addr: dma_bld_desc.desc.buf_addr,
          len: dma_bld_desc.desc.buf_len
      };

  clm_fifo_ram #(
      .WIDTH($bits(buf_t)),
      .DEPTH(DESC_DEPTH)
  ) u_bufs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (buf_valid),
      .in_ready (buf_in_ready),
      .in_data  (buf_in),
      .count    (buf_count),
      .out_valid(buf_head_valid),
      .out_ready(buf_pop),
      .out_data (buf_out)
  );

  // Drop the buffer request of an MPDU the framer has passed, unless it is already offered.
  // A passed MPDU is handed back whatever its data, and its reads would hold the category
  // busy for a slow host's round trips before the plan can be made again.
  assign fetch_bld_buf_index = buf_out.index;
  assign buf_drop = buf_head_valid && bld_fetch_buf_passed && !offered_q;
  assign agg_dma_data_req_valid = buf_head_valid && (offered_q || !bld_fetch_buf_passed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= agg_dma_data_req_valid && !dma_agg_data_req_ready;
    end
  end

  // Tell the packer, for each buffer in order, whether its data will come
  clm_fifo #(
      .WIDTH(1),
      .DEPTH(FATE_DEPTH)
  ) u_fates (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (buf_pop),
      .in_ready (fate_in_ready),
      .in_data  (buf_drop),
      .out_valid(fetch_bld_fate_valid),
      .out_ready(bld_fetch_fate_ready),
      .out_data (fetch_bld_fate_dropped),
      .count    (fate_count)
  );

  // Follow the MPDU of each landing descriptor, an empty answer's stand-ins included
  assign land_job_push = job_take && !str_bld_job_skip;
  assign land_job_in   = '{index: str_bld_job_index, descs: str_bld_job_rec.descs};
  assign land_job_pop  = land_valid && desc_in_ready && (land_got_q + 1'b1 == land_job.descs);

  clm_fifo #(
      .WIDTH($bits(land_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_land_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (land_job_push),
      .in_ready (land_job_in_ready),
      .in_data  (land_job_in),
      .out_valid(land_job_valid),
      .out_ready(land_job_pop),
      .out_data (land_job),
      .count    (land_job_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_got_q <= '0;
    end else if (land_job_pop) begin
      land_got_q <= '0;
    end else if (land_valid && desc_in_ready) begin
      land_got_q <= land_got_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (data_pop) begin
      tag_q <= tag_q + 1'b1;
    end
  end

  always_comb begin
    agg_dma_data_req = '0;
    agg_dma_data_req.addr = buf_out.addr;
    agg_dma_data_req.len = buf_out.len;
    agg_dma_data_req.tag = tag_q;
  end

  // The reservations keep every queue from filling, which the checker asserts
  assign unused_fetch = ^{desc_in_ready, desc_count, buf_in_ready, buf_count, read_valid,
                          read_fifo_count, dma_bld_desc.txq, dma_bld_desc.index, fate_in_ready,
                          fate_count, land_job_in_ready, land_job_valid, land_job_count};

  // Report MPDUs held here
  assign fetch_bld_busy = (job_count != '0) || open_valid_q || (desc_resv_q != '0) ||
                          (data_resv_q != '0);
  assign fetch_bld_ac = ac_q;
  assign fetch_bld_hdr = hdr_q;

endmodule
