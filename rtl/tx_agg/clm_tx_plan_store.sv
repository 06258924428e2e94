// Plan buffers

module clm_tx_plan_store
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Planner writes
    input  logic                        pln_str_rec_wr_valid,
    input  ac_e                         pln_str_rec_wr_ac,
    input  logic     [PLAN_INDEX_W-1:0] pln_str_rec_wr_index,
    input  pln_rec_t                    pln_str_rec_wr,
    input  logic                        pln_str_hdr_valid,
    input  ac_e                         pln_str_hdr_ac,
    input  pln_hdr_t                    pln_str_hdr,
    output logic     [      AC_NUM-1:0] str_pln_free,

    // Channel access
    output logic        [AC_NUM-1:0] agg_ca_plan_valid,
    output plan_info_t  [AC_NUM-1:0] agg_ca_plan_info,
    input  logic                     ca_agg_start_valid,
    input  plan_start_t              ca_agg_start,

    // Framer feed
    output logic       pln_frm_start_valid,
    input  logic       frm_pln_start_ready,
    output frm_start_t pln_frm_start,
    output logic       pln_frm_mpdu_valid,
    input  logic       frm_pln_mpdu_ready,
    output frm_mpdu_t  pln_frm_mpdu,
    input  logic       frm_pln_done_valid,

    // Builder jobs and results
    output logic                        str_bld_job_valid,
    input  logic                        bld_str_job_ready,
    output ac_e                         str_bld_job_ac,
    output logic     [PLAN_INDEX_W-1:0] str_bld_job_index,
    output pln_rec_t                    str_bld_job_rec,
    output pln_hdr_t                    str_bld_job_hdr,
    input  logic                        bld_str_busy,
    input  ac_e                         bld_str_busy_ac,
    input  logic                        bld_str_done_valid,
    input  ac_e                         bld_str_done_ac,
    input  logic     [PLAN_INDEX_W-1:0] bld_str_done_index,
    input  logic                        bld_str_done_ok,
    input  logic     [ STG_BLOCK_W-1:0] bld_str_done_block,
    output logic                        str_bld_done_keep
);

  localparam int unsigned REC_W = $bits(pln_rec_t);
  localparam int unsigned RAM_ADDR_W = 2 + PLAN_INDEX_W;

  // Plan headers and progress
  pln_hdr_t     [      AC_NUM-1:0]                                  hdr_q;
  logic         [      AC_NUM-1:0]                                  built_q;
  logic         [      AC_NUM-1:0]                                  started_q;
  logic         [      AC_NUM-1:0][           6:0]                  build_next_q;
  stage_state_e [      AC_NUM-1:0][PLAN_MPDUS-1:0]                  stage_q;
  logic         [      AC_NUM-1:0][PLAN_MPDUS-1:0][STG_BLOCK_W-1:0] block_q;

  // Feed state
  logic                                                             feed_active_q;
  ac_e                                                              feed_ac_q;
  logic                                                             feed_start_q;
  logic         [             6:0]                                  feed_next_q;
  logic                                                             feed_rec_valid_q;
  logic                                                             feed_rd_pending_q;
  pln_rec_t                                                         feed_rec_q;
  logic         [PLAN_INDEX_W-1:0]                                  feed_index_q;

  // Builder job state
  logic                                                             job_rd_pending_q;
  ac_e                                                              job_ac_q;
  logic                                                             job_valid_q;
  pln_rec_t                                                         job_rec_q;

  // Record RAM port
  logic                                                             rd_en;
  logic         [  RAM_ADDR_W-1:0]                                  rd_addr;
  logic         [       REC_W-1:0]                                  rd_data;
  logic                                                             feed_rd;
  logic                                                             job_rd;
  logic                                                             job_pick_valid;
  ac_e                                                              job_pick_ac;
  stage_state_e                                                     feed_stage;
  logic                                                             feed_take;
  logic                                                             done_skipped;

  clm_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(AC_NUM * PLAN_MPDUS)
  ) u_rec_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (pln_str_rec_wr_valid),
      .wr_addr({pln_str_rec_wr_ac, pln_str_rec_wr_index}),
      .wr_data(pln_str_rec_wr)
  );

  // Offer free buffers to the planner
  always_comb begin
    for (int unsigned a = 0; a < AC_NUM; a++) begin
      str_pln_free[a] = !built_q[a] && !(bld_str_busy && (bld_str_busy_ac == ac_e'(a))) &&
                        !(job_valid_q && (job_ac_q == ac_e'(a)));
    end
  end

  // Report plans whose first MPDU is staged
  always_comb begin
    for (int unsigned a = 0; a < AC_NUM; a++) begin
      agg_ca_plan_valid[a] = built_q[a] && !started_q[a] && (stage_q[a][0] != STAGE_WAIT);
      agg_ca_plan_info[a]  = hdr_q[a].info;
    end
  end

  // Pick the next MPDU to build, highest category first
  always_comb begin
    job_pick_valid = 1'b0;
    job_pick_ac = AC_BK;
    for (int unsigned a = 0; a < AC_NUM; a++) begin
      if (built_q[a] && (build_next_q[a] < hdr_q[a].info.mpdus)) begin
        job_pick_valid = 1'b1;
        job_pick_ac = ac_e'(a);
      end
    end
  end

  // Share the record RAM, the framer feed first
  assign feed_rd = feed_active_q && !feed_rec_valid_q && !feed_rd_pending_q &&
                   (feed_next_q < hdr_q[feed_ac_q].info.mpdus);
  assign job_rd = !feed_rd && job_pick_valid && !job_valid_q && !job_rd_pending_q &&
                  !(pln_str_rec_wr_valid && (pln_str_rec_wr_ac == job_pick_ac));
  assign rd_en = feed_rd || job_rd;
  assign rd_addr = feed_rd ? {feed_ac_q, feed_next_q[PLAN_INDEX_W-1:0]} :
                             {job_pick_ac, build_next_q[job_pick_ac][PLAN_INDEX_W-1:0]};

  // Feed the framer
  assign pln_frm_start_valid = feed_start_q;

  always_comb begin
    pln_frm_start = '0;
    pln_frm_start.txvector = hdr_q[feed_ac_q].info.txvector;
    pln_frm_start.duration_us = hdr_q[feed_ac_q].info.duration_us;
    pln_frm_start.ac = feed_ac_q;
    pln_frm_start.txq = hdr_q[feed_ac_q].info.txq;
    pln_frm_start.mpdus = hdr_q[feed_ac_q].info.mpdus;
  end

  assign feed_stage = stage_q[feed_ac_q][feed_index_q];
  assign pln_frm_mpdu_valid = feed_rec_valid_q;
  assign feed_take = pln_frm_mpdu_valid && frm_pln_mpdu_ready;

  always_comb begin
    pln_frm_mpdu = '0;
    pln_frm_mpdu.sn = feed_rec_q.sn;
    pln_frm_mpdu.mpdu_len = feed_rec_q.mpdu_len;
    pln_frm_mpdu.retry = feed_rec_q.retry;
    pln_frm_mpdu.first_block = block_q[feed_ac_q][feed_index_q];
    pln_frm_mpdu.status = TXS_FETCH_ERROR;
    unique case (feed_stage)
      STAGE_DONE: pln_frm_mpdu.state = MPDU_STAGED;
      STAGE_FAILED: pln_frm_mpdu.state = MPDU_FAILED;
      default: pln_frm_mpdu.state = MPDU_LATE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_active_q <= 1'b0;
      feed_ac_q <= AC_BK;
      feed_start_q <= 1'b0;
      feed_next_q <= '0;
      feed_rec_valid_q <= 1'b0;
      feed_rd_pending_q <= 1'b0;
      feed_rec_q <= '0;
      feed_index_q <= '0;
    end else begin
      if (ca_agg_start_valid && built_q[ca_agg_start.ac] && !started_q[ca_agg_start.ac] &&
          !feed_active_q) begin
        feed_active_q <= 1'b1;
        feed_ac_q <= ca_agg_start.ac;
        feed_start_q <= 1'b1;
        feed_next_q <= '0;
      end
      if (feed_start_q && frm_pln_start_ready) begin
        feed_start_q <= 1'b0;
      end
      feed_rd_pending_q <= feed_rd;
      if (feed_rd) begin
        feed_index_q <= feed_next_q[PLAN_INDEX_W-1:0];
        feed_next_q  <= feed_next_q + 7'd1;
      end
      if (feed_rd_pending_q) begin
        feed_rec_q <= pln_rec_t'(rd_data);
        feed_rec_valid_q <= 1'b1;
      end else if (feed_take) begin
        feed_rec_valid_q <= 1'b0;
      end
      if (frm_pln_done_valid) begin
        feed_active_q <= 1'b0;
      end
    end
  end

  // Present build jobs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_rd_pending_q <= 1'b0;
      job_ac_q <= AC_BK;
      job_valid_q <= 1'b0;
      job_rec_q <= '0;
    end else begin
      job_rd_pending_q <= job_rd;
      if (job_rd) begin
        job_ac_q <= job_pick_ac;
      end
      if (job_rd_pending_q) begin
        job_valid_q <= 1'b1;
        job_rec_q   <= pln_rec_t'(rd_data);
      end else if (bld_str_job_ready || !str_bld_job_valid) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  // Drop a job whose plan has gone or whose MPDU the framer has passed
  assign str_bld_job_valid = job_valid_q && built_q[job_ac_q] &&
                             (stage_q[job_ac_q][build_next_q[job_ac_q][PLAN_INDEX_W-1:0]] ==
                              STAGE_WAIT);
  assign str_bld_job_ac = job_ac_q;
  assign str_bld_job_index = build_next_q[job_ac_q][PLAN_INDEX_W-1:0];
  assign str_bld_job_rec = job_rec_q;
  assign str_bld_job_hdr = hdr_q[job_ac_q];

  // Keep the staged copy unless the framer passed the MPDU while it was fetched
  assign done_skipped = (stage_q[bld_str_done_ac][bld_str_done_index] == STAGE_SKIPPED) ||
                        (feed_take && (feed_ac_q == bld_str_done_ac) &&
                         (feed_index_q == bld_str_done_index));
  assign str_bld_done_keep = bld_str_done_ok && !done_skipped;

  // Track plans and MPDU staging states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_q <= '0;
      built_q <= '0;
      started_q <= '0;
      build_next_q <= '0;
      stage_q <= '0;
    end else begin
      if (pln_str_hdr_valid) begin
        hdr_q[pln_str_hdr_ac] <= pln_str_hdr;
        built_q[pln_str_hdr_ac] <= 1'b1;
        started_q[pln_str_hdr_ac] <= 1'b0;
        build_next_q[pln_str_hdr_ac] <= '0;
        stage_q[pln_str_hdr_ac] <= '0;
      end
      if (ca_agg_start_valid && built_q[ca_agg_start.ac] && !feed_active_q) begin
        started_q[ca_agg_start.ac] <= 1'b1;
      end
      if (str_bld_job_valid && bld_str_job_ready) begin
        build_next_q[job_ac_q] <= build_next_q[job_ac_q] + 7'd1;
      end
      if (job_valid_q && !str_bld_job_valid) begin
        build_next_q[job_ac_q] <= build_next_q[job_ac_q] + 7'd1;
      end
      if (bld_str_done_valid && !done_skipped) begin
        stage_q[bld_str_done_ac][bld_str_done_index] <= bld_str_done_ok ? STAGE_DONE : STAGE_FAILED;
      end
      if (feed_take && (feed_stage == STAGE_WAIT)) begin
        stage_q[feed_ac_q][feed_index_q] <= STAGE_SKIPPED;
      end
      if (frm_pln_done_valid) begin
        built_q[feed_ac_q]   <= 1'b0;
        started_q[feed_ac_q] <= 1'b0;
      end
    end
  end

  // Remember the first block of each staged MPDU
  always_ff @(posedge clk) begin
    if (bld_str_done_valid) begin
      block_q[bld_str_done_ac][bld_str_done_index] <= bld_str_done_block;
    end
  end

endmodule
