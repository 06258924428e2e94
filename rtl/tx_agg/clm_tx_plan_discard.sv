// Stale plan discard

module clm_tx_plan_discard
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Plans and the record RAM
    input  logic         [      AC_NUM-1:0] str_dsc_stale,
    input  logic         [             6:0] str_dsc_mpdus,
    input  queue_t                          str_dsc_txq,
    input  logic         [  SESS_GEN_W-1:0] str_dsc_gen,
    input  stage_state_e                    str_dsc_stage,
    input  logic         [ STG_BLOCK_W-1:0] str_dsc_block,
    input  logic                            str_dsc_feed_rd,
    output logic                            dsc_str_rd,
    output logic         [PLAN_INDEX_W-1:0] dsc_str_rd_index,
    input  pln_rec_t                        str_dsc_rd_rec,
    output logic                            dsc_str_finish,
    output ac_e                             dsc_str_ac,
    output logic         [PLAN_INDEX_W-1:0] dsc_str_index,

    // Builder activity
    input logic bld_str_busy,
    input ac_e  bld_str_busy_ac,

    // Unsent reports and block returns
    output logic                          str_tba_event_valid,
    input  logic                          tba_str_event_ready,
    output tba_event_t                    str_tba_event,
    output logic                          dsc_str_free_valid,
    input  logic                          str_dsc_free_ready,
    output ac_e                           dsc_str_free_ac,
    output logic       [ STG_BLOCK_W-1:0] dsc_str_free_block,
    output logic       [MPDU_BLOCK_W-1:0] dsc_str_free_count
);

  localparam int unsigned BLOCK_BYTES_W = 8;
  localparam int unsigned CHAIN_DEPTH = 8;
  localparam int unsigned CHAIN_W = $bits(ac_e) + STG_BLOCK_W + MPDU_BLOCK_W;

  typedef enum logic [1:0] {
    DS_IDLE = 2'd0,
    DS_READ = 2'd1,
    DS_WAIT = 2'd2,
    DS_ACT  = 2'd3
  } discard_state_e;

  discard_state_e                         disc_state_q;
  ac_e                                    disc_ac_q;
  logic           [                  6:0] disc_next_q;
  logic           [     PLAN_INDEX_W-1:0] disc_index_q;
  pln_rec_t                               disc_rec_q;
  logic                                   disc_event_due_q;
  logic                                   disc_free_due_q;
  logic                                   disc_pick_valid;
  ac_e                                    disc_pick_ac;
  logic                                   disc_rd;
  logic                                   disc_finish;
  logic                                   chain_in_valid;
  logic                                   chain_in_ready;
  logic           [          CHAIN_W-1:0] chain_in;
  logic           [          CHAIN_W-1:0] chain_out;
  logic           [$clog2(CHAIN_DEPTH):0] chain_count;
  logic                                   unused_chain_count;
  logic           [     MPDU_BLOCK_W-1:0] chain_blocks;

  // Pick a stale plan to discard
  always_comb begin
    disc_pick_valid = 1'b0;
    disc_pick_ac = AC_BK;
    for (int unsigned a = 0; a < AC_NUM; a++) begin
      if (str_dsc_stale[a]) begin
        disc_pick_valid = 1'b1;
        disc_pick_ac = ac_e'(a);
      end
    end
  end

  // Read the record RAM after the framer feed
  assign disc_rd = !str_dsc_feed_rd && (disc_state_q == DS_READ) && (disc_next_q < str_dsc_mpdus);
  assign dsc_str_rd = disc_rd;
  assign dsc_str_rd_index = disc_next_q[PLAN_INDEX_W-1:0];

  // Walk the discarded plan: return new MPDUs to the scoreboard as unsent and free staged copies.
  // Retries are still failed in the scoreboard and need no report.
  // The discard ends only once the builder has left the category, so the plan stays held
  // until it can be asked for again.
  assign disc_finish = (disc_state_q == DS_READ) && (disc_next_q >= str_dsc_mpdus) &&
                       !(bld_str_busy && (bld_str_busy_ac == disc_ac_q));
  assign dsc_str_finish = disc_finish;
  assign dsc_str_ac = disc_ac_q;
  assign dsc_str_index = disc_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disc_state_q <= DS_IDLE;
      disc_ac_q <= AC_BK;
      disc_next_q <= '0;
      disc_index_q <= '0;
      disc_rec_q <= '0;
      disc_event_due_q <= 1'b0;
      disc_free_due_q <= 1'b0;
    end else begin
      unique case (disc_state_q)
        DS_IDLE: begin
          if (disc_pick_valid) begin
            disc_state_q <= DS_READ;
            disc_ac_q <= disc_pick_ac;
            disc_next_q <= '0;
          end
        end
        DS_READ: begin
          if (disc_finish) begin
            disc_state_q <= DS_IDLE;
          end else if (disc_rd) begin
            disc_state_q <= DS_WAIT;
            disc_index_q <= disc_next_q[PLAN_INDEX_W-1:0];
            disc_next_q  <= disc_next_q + 7'd1;
          end
        end
        DS_WAIT: begin
          disc_state_q <= DS_ACT;
          disc_rec_q <= str_dsc_rd_rec;
          disc_event_due_q <= !str_dsc_rd_rec.retry;
          disc_free_due_q <= (str_dsc_stage == STAGE_DONE);
        end
        default: begin
          if (str_tba_event_valid && tba_str_event_ready) begin
            disc_event_due_q <= 1'b0;
          end
          if (chain_in_valid && chain_in_ready) begin
            disc_free_due_q <= 1'b0;
          end
          if ((!disc_event_due_q || tba_str_event_ready) &&
              (!disc_free_due_q || chain_in_ready)) begin
            disc_state_q <= DS_READ;
          end
        end
      endcase
    end
  end

  assign str_tba_event_valid = (disc_state_q == DS_ACT) && disc_event_due_q;

  always_comb begin
    str_tba_event = '0;
    str_tba_event.kind = TBA_EV_UNSENT;
    str_tba_event.txq = str_dsc_txq;
    str_tba_event.ssn = disc_rec_q.sn;
    str_tba_event.status = TXS_OK;
    str_tba_event.gen = str_dsc_gen;
  end

  // Queue the chain of each staged MPDU. The walk goes on while the block returns run one
  // block at a time behind it, so a rebuilt plan can be asked for sooner.
  assign chain_blocks = MPDU_BLOCK_W'((disc_rec_q.mpdu_len +
                                       MPDU_LEN_W'(STG_BLOCK_BYTES - 1 - 4)) >> BLOCK_BYTES_W);
  assign chain_in_valid = (disc_state_q == DS_ACT) && disc_free_due_q;
  assign chain_in = {disc_ac_q, str_dsc_block, chain_blocks};

  clm_fifo #(
      .WIDTH(CHAIN_W),
      .DEPTH(CHAIN_DEPTH)
  ) u_chain_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chain_in_valid),
      .in_ready (chain_in_ready),
      .in_data  (chain_in),
      .out_valid(dsc_str_free_valid),
      .out_ready(str_dsc_free_ready),
      .out_data (chain_out),
      .count    (chain_count)
  );

  assign {dsc_str_free_ac, dsc_str_free_block, dsc_str_free_count} = chain_out;
  assign unused_chain_count = ^chain_count;

endmodule
