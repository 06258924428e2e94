// Air-time checker

module clm_airtime_chk
  import clm_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    rsp_at_req_valid,
    input at_req_t rsp_at_req,
    input logic    at_rsp_req_ready,
    input logic    at_rsp_rsp_valid,
    input at_rsp_t at_rsp_rsp,
    input logic    ca_at_req_valid,
    input at_req_t ca_at_req,
    input logic    at_ca_req_ready,
    input logic    at_ca_rsp_valid,
    input at_rsp_t at_ca_rsp,
    input logic    agg_at_req_valid,
    input at_req_t agg_at_req,
    input logic    at_agg_req_ready,
    input logic    at_agg_rsp_valid,
    input at_rsp_t at_agg_rsp
);

  localparam int unsigned LATENCY_MAX = 40;
  localparam int unsigned DEPTH = 64;

  logic [AT_CLIENTS-1:0] take;
  logic [AT_CLIENTS-1:0] answer;
  logic [  AT_TAG_W-1:0] take_tag  [AT_CLIENTS];
  logic [  AT_TAG_W-1:0] answer_tag[AT_CLIENTS];

  assign take[AT_CLIENT_RESP] = rsp_at_req_valid && at_rsp_req_ready;
  assign take[AT_CLIENT_CHAN] = ca_at_req_valid && at_ca_req_ready;
  assign take[AT_CLIENT_AGG] = agg_at_req_valid && at_agg_req_ready;
  assign answer[AT_CLIENT_RESP] = at_rsp_rsp_valid;
  assign answer[AT_CLIENT_CHAN] = at_ca_rsp_valid;
  assign answer[AT_CLIENT_AGG] = at_agg_rsp_valid;
  assign take_tag[AT_CLIENT_RESP] = rsp_at_req.tag;
  assign take_tag[AT_CLIENT_CHAN] = ca_at_req.tag;
  assign take_tag[AT_CLIENT_AGG] = agg_at_req.tag;
  assign answer_tag[AT_CLIENT_RESP] = at_rsp_rsp.tag;
  assign answer_tag[AT_CLIENT_CHAN] = at_ca_rsp.tag;
  assign answer_tag[AT_CLIENT_AGG] = at_agg_rsp.tag;

  // One request taken per cycle
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take));

  // Fixed priority, response generator first
  a_priority_chan :
  assert property (@(posedge clk) disable iff (!rst_n) at_ca_req_ready |-> !rsp_at_req_valid);

  a_priority_agg :
  assert property (@(posedge clk) disable iff (!rst_n)
    at_agg_req_ready |-> !rsp_at_req_valid && !ca_at_req_valid);

  // Nothing taken or answered in reset
  a_closed_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !at_rsp_req_ready && !at_ca_req_ready && !at_agg_req_ready && answer == '0);

  // Closed in the first cycle after reset
  a_closed_after_reset :
  assert property (@(posedge clk) rst_n && !$past(
      rst_n
  ) |-> !at_rsp_req_ready && !at_ca_req_ready && !at_agg_req_ready);

  // Track each client's requests in order, with the cycle each was taken
  // Keep each queue as a ring with a head index, so that an answer moves one index
  // instead of shifting every entry, and no entry is written without a request.
  localparam int unsigned INDEX_W = $clog2(DEPTH);

  logic            [AT_TAG_W-1:0] shadow_tag_q   [AT_CLIENTS] [DEPTH];
  longint unsigned                shadow_stamp_q [AT_CLIENTS] [DEPTH];
  logic            [ INDEX_W-1:0] shadow_head_q  [AT_CLIENTS];
  int unsigned                    shadow_count_q [AT_CLIENTS];
  logic            [AT_TAG_W-1:0] oldest_tag     [AT_CLIENTS];
  int unsigned                    oldest_age     [AT_CLIENTS];
  longint unsigned                shadow_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow_cycle_q <= 0;
    else shadow_cycle_q <= shadow_cycle_q + 1;
  end

  for (genvar c = 0; c < AT_CLIENTS; c++) begin : g_client
    // Read the oldest entry outside the properties, so that they sample one entry
    // rather than the whole queue
    assign oldest_tag[c] = shadow_tag_q[c][shadow_head_q[c]];
    assign oldest_age[c] = (shadow_count_q[c] != 0) ?
        int'(shadow_cycle_q - shadow_stamp_q[c][shadow_head_q[c]]) : 0;

    // Answer within the bound
    a_latency :
    assert property (@(posedge clk) disable iff (!rst_n) oldest_age[c] <= LATENCY_MAX);

    // Answer only what was asked
    a_answer_owed :
    assert property (@(posedge clk) disable iff (!rst_n) answer[c] |-> shadow_count_q[c] != 0);

    // Answer in request order
    a_answer_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      answer[c] && shadow_count_q[c] != 0 |-> answer_tag[c] == oldest_tag[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_head_q[c]  <= '0;
        shadow_count_q[c] <= 0;
      end else begin
        automatic logic [INDEX_W-1:0] head = shadow_head_q[c];
        automatic int unsigned count = shadow_count_q[c];
        if (answer[c] && count != 0) begin
          head = head + 1'b1;
          count--;
        end
        if (take[c] && count < DEPTH) begin
          shadow_tag_q[c][head+INDEX_W'(count)] <= take_tag[c];
          shadow_stamp_q[c][head+INDEX_W'(count)] <= shadow_cycle_q;
          count++;
        end
        shadow_head_q[c]  <= head;
        shadow_count_q[c] <= count;
      end
    end
  end

endmodule

bind clm_airtime clm_airtime_chk u_airtime_chk (.*);
