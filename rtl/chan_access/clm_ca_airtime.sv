// Air-time requests of channel access

module clm_ca_airtime
  import clm_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic        [15:0] rts_threshold,
    input nonht_rate_e       control_rate,

    // Head plans
    input logic       [AC_NUM-1:0] agg_ca_plan_valid,
    input plan_info_t [AC_NUM-1:0] agg_ca_plan_info,

    // Started PPDU
    input logic                  charge_start,
    input logic                  charge_defer,
    input logic                  charge_commit,
    input logic                  charge_cancel,
    input ac_e                   charge_start_ac,
    input phy_rate_t             charge_start_rate,
    input logic [PSDU_LEN_W-1:0] charge_start_length,

    // RTS Durations and charges
    output logic [AC_NUM-1:0]           rts_match,
    output logic [AC_NUM-1:0][US_W-1:0] rts_duration,
    output logic [AC_NUM-1:0]           charge_hold,
    output logic                        charge_valid,
    output ac_e                         charge_ac,
    output logic [       CYC_W-1:0]     charge_cycles,

    // Air-time unit
    output logic    ca_at_req_valid,
    output at_req_t ca_at_req,
    input  logic    at_ca_req_ready,
    input  logic    at_ca_rsp_valid,
    input  at_rsp_t at_ca_rsp
);

  // What the RTS Duration of a plan depends on
  typedef struct packed {
    logic [CYC_W-1:0] ppdu_cycles;
    phy_bw_e          bw;
    nonht_rate_e      rate;
  } rts_key_t;

  logic       [AC_NUM-1:0]                 charge_want_q;
  phy_rate_t  [AC_NUM-1:0]                 charge_rate_q;
  logic       [AC_NUM-1:0][PSDU_LEN_W-1:0] charge_length_q;
  ac_e                                     charge_pick;
  logic       [AC_NUM-1:0]                 cat_use_rts;
  rts_key_t   [AC_NUM-1:0]                 rts_key;
  rts_key_t   [AC_NUM-1:0]                 rts_key_q;
  logic       [AC_NUM-1:0][      US_W-1:0] rts_duration_q;
  logic       [AC_NUM-1:0]                 rts_busy_q;
  logic       [AC_NUM-1:0]                 rts_done_q;
  logic       [AC_NUM-1:0]                 rts_want;
  logic                                    rts_any;
  ac_e                                     rts_pick;
  ac_e                                     rts_rsp_ac;
  logic                                    rts_duration_valid;
  logic                                    at_valid_q;
  at_req_t                                 at_req_q;
  logic                                    at_load;
  logic                                    unused_fields;

  // Ask the RTS Duration of each head plan while it counts down, so that the RTS leaves on the
  // slot boundary. An answer counts only while the plan still has the time and rates it was
  // asked for, because a rebuilt plan can change them before the win.
  always_comb begin
    for (int c = 0; c < AC_NUM; c++) begin
      cat_use_rts[c] = agg_ca_plan_info[c].needs_rts ||
          rts_length_above(agg_ca_plan_info[c].txvector.psdu_length, rts_threshold);
      rts_key[c].ppdu_cycles = agg_ca_plan_info[c].ppdu_cycles;
      rts_key[c].bw = agg_ca_plan_info[c].txvector.rate.bw;
      rts_key[c].rate = control_rate;
      rts_match[c] = rts_done_q[c] && (rts_key_q[c] == rts_key[c]);
      rts_want[c] = agg_ca_plan_valid[c] && cat_use_rts[c] && !rts_busy_q[c] && !rts_match[c];
    end
  end

  // Ask for the highest category first
  always_comb begin
    rts_any  = |rts_want;
    rts_pick = AC_BK;
    for (int c = 0; c < AC_NUM; c++) begin
      if (rts_want[c]) begin
        rts_pick = ac_e'(c);
      end
    end
  end

  assign rts_duration_valid = at_ca_rsp_valid && !at_ca_rsp.tag[AT_TAG_W-1];
  assign rts_rsp_ac = ac_e'(at_ca_rsp.tag[1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rts_busy_q <= '0;
      rts_done_q <= '0;
    end else begin
      for (int c = 0; c < AC_NUM; c++) begin
        if (at_load && rts_any && (rts_pick == ac_e'(c))) begin
          rts_busy_q[c] <= 1'b1;
          rts_done_q[c] <= 1'b0;
        end else if (rts_duration_valid && (rts_rsp_ac == ac_e'(c))) begin
          rts_busy_q[c] <= 1'b0;
          rts_done_q[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < AC_NUM; c++) begin
      if (at_load && rts_any && (rts_pick == ac_e'(c))) begin
        rts_key_q[c] <= rts_key[c];
      end
      if (rts_duration_valid && (rts_rsp_ac == ac_e'(c))) begin
        rts_duration_q[c] <= at_ca_rsp.duration_us;
      end
    end
  end

  // Queue air-time requests, the RTS Durations first. A deferred charge holds the category from
  // the start and is asked for only at its commit, or dropped with the hold at its cancel.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_want_q <= '0;
      charge_hold   <= '0;
    end else begin
      for (int c = 0; c < AC_NUM; c++) begin
        if (charge_start && (charge_start_ac == ac_e'(c))) begin
          charge_want_q[c] <= !charge_defer;
          charge_hold[c]   <= 1'b1;
        end else begin
          if (charge_commit && (charge_start_ac == ac_e'(c))) begin
            charge_want_q[c] <= 1'b1;
          end else if (at_load && !rts_any && (charge_pick == ac_e'(c))) begin
            charge_want_q[c] <= 1'b0;
          end
          if ((charge_valid && (charge_ac == ac_e'(c))) ||
              (charge_cancel && (charge_start_ac == ac_e'(c)))) begin
            charge_hold[c] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (charge_start) begin
      charge_rate_q[charge_start_ac]   <= charge_start_rate;
      charge_length_q[charge_start_ac] <= charge_start_length;
    end
  end

  // Charge the highest category first
  always_comb begin
    charge_pick = AC_BK;
    for (int c = 0; c < AC_NUM; c++) begin
      if (charge_want_q[c]) begin
        charge_pick = ac_e'(c);
      end
    end
  end

  assign charge_valid = at_ca_rsp_valid && at_ca_rsp.tag[AT_TAG_W-1];
  assign charge_ac = ac_e'(at_ca_rsp.tag[1:0]);
  assign charge_cycles = at_ca_rsp.ppdu_cycles;
  assign at_load = (!at_valid_q || at_ca_req_ready) && (rts_any || (charge_want_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_valid_q <= 1'b0;
      at_req_q   <= '0;
    end else if (!at_valid_q || at_ca_req_ready) begin
      at_valid_q <= rts_any || (charge_want_q != '0);
      if (rts_any) begin
        at_req_q.op <= AT_OP_DUR_ADD;
        at_req_q.tag <= {1'b0, (AT_TAG_W - 3)'(0), rts_pick};
        at_req_q.rate <= '0;
        at_req_q.rate.format <= FMT_NON_HT;
        at_req_q.rate.mcs <= 4'(control_rate);
        at_req_q.rate.bw <= rts_key[rts_pick].bw;
        at_req_q.length <= PSDU_LEN_W'(CTS_LEN);
        at_req_q.cycles <= rts_key[rts_pick].ppdu_cycles + CYC_W'(2 * SIFS_CYC);
      end else begin
        at_req_q.op <= AT_OP_TIME;
        at_req_q.tag <= {1'b1, (AT_TAG_W - 3)'(0), charge_pick};
        at_req_q.rate <= charge_rate_q[charge_pick];
        at_req_q.length <= charge_length_q[charge_pick];
        at_req_q.cycles <= '0;
      end
    end
  end

  assign ca_at_req_valid = at_valid_q;
  assign ca_at_req = at_req_q;

  assign rts_duration = rts_duration_q;

  // Leave the answer fields used elsewhere
  assign unused_fields = ^{at_ca_rsp.tag[AT_TAG_W-2:2], at_ca_rsp.nsym, at_ca_rsp.psdu_padded,
      at_ca_rsp.fit_length};

endmodule
