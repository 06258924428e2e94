// Transmit session setup counts

module clm_tba_fence
  import clm_pkg::*;
#(
    parameter int unsigned SESSIONS = 16,
    parameter int unsigned GEN_W = 4
) (
    input logic clk,
    input logic rst_n,

    // Session writes
    input logic   setup_valid,
    input queue_t setup_txq,

    // Tags of queued events
    input  queue_t             ca_push_txq,
    output logic   [GEN_W-1:0] ca_push_gen,
    input  logic               agg_push_session,
    input  logic   [GEN_W-1:0] agg_push_plan_gen,
    output logic   [GEN_W-1:0] agg_push_gen,
    input  logic               new_push_session,
    input  logic   [GEN_W-1:0] new_push_plan_gen,
    output logic   [GEN_W-1:0] new_push_gen,
    input  queue_t             life_push_txq,
    output logic   [GEN_W-1:0] life_push_gen,
    input  queue_t             bar_head_txq,
    input  logic   [GEN_W-1:0] bar_head_gen,
    output logic               bar_head_current,

    // Events at issue
    input  queue_t             issue_txq,
    output logic   [GEN_W-1:0] issue_gen,
    input  queue_t             ca_head_txq,
    input  logic   [GEN_W-1:0] ca_head_gen,
    output logic               ca_head_current,
    input  queue_t             agg_head_txq,
    input  logic   [GEN_W-1:0] agg_head_gen,
    output logic               agg_head_current,
    input  queue_t             new_head_txq,
    input  logic   [GEN_W-1:0] new_head_gen,
    output logic               new_head_current,
    input  queue_t             life_head_txq,
    input  logic   [GEN_W-1:0] life_head_gen,
    output logic               life_head_current,

    // Drops of the plan the retry unit walks
    input  logic               retry_load,
    input  logic   [GEN_W-1:0] retry_load_gen,
    output logic   [GEN_W-1:0] retry_gen,
    input  queue_t             drop_txq,
    output logic               drop_current
);

  localparam int unsigned INDEX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;

  logic [SESSIONS-1:0][GEN_W-1:0] gen_q;
  logic [   GEN_W-1:0]            retry_gen_q;

  function automatic logic [GEN_W-1:0] gen_of(input queue_t txq);
    return txq.is_session ? gen_q[INDEX_W'(txq.session)] : '0;
  endfunction

  // Count the writes of each session entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q <= '0;
    end else if (setup_valid && setup_txq.is_session) begin
      gen_q[INDEX_W'(setup_txq.session)] <= gen_q[INDEX_W'(setup_txq.session)] + 1'b1;
    end
  end

  // Tag each event with the count when it is queued. A planner or framer report belongs to a
  // plan and can be queued long after a later write, so it carries the count its plan was
  // given with the retry stream instead.
  assign ca_push_gen       = gen_of(ca_push_txq);
  assign agg_push_gen      = agg_push_session ? agg_push_plan_gen : '0;
  assign new_push_gen      = new_push_session ? new_push_plan_gen : '0;
  assign life_push_gen     = gen_of(life_push_txq);
  assign issue_gen         = gen_of(issue_txq);

  // Compare the tag at the head of each queue with the count now
  assign ca_head_current   = (ca_head_gen == gen_of(ca_head_txq));
  assign agg_head_current  = (agg_head_gen == gen_of(agg_head_txq));
  assign bar_head_current  = (bar_head_gen == gen_of(bar_head_txq));
  assign new_head_current  = (new_head_gen == gen_of(new_head_txq));
  assign life_head_current = (life_head_gen == gen_of(life_head_txq));

  // Keep the count of the plan the retry unit walks, and give it with the retry stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_gen_q <= '0;
    end else if (retry_load) begin
      retry_gen_q <= retry_load_gen;
    end
  end

  assign retry_gen = retry_gen_q;
  assign drop_current = (retry_gen_q == gen_of(drop_txq));

endmodule
