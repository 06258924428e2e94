// Planner air-time queries

module clm_tx_plan_time
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t reg_all_cfg,

    // Planner
    input  time_phase_e                  pln_time_phase,
    input  phy_rate_t                    pln_time_rate,
    input  logic                         pln_time_vht,
    input  logic        [     CYC_W-1:0] pln_time_budget,
    input  logic        [PSDU_LEN_W-1:0] pln_time_length,
    output logic                         time_pln_done,
    output logic        [          15:0] time_pln_duration,
    output logic        [PSDU_LEN_W-1:0] time_pln_fit_plain,
    output logic        [PSDU_LEN_W-1:0] time_pln_fit_rts,
    output logic        [PSDU_LEN_W-1:0] time_pln_fit_max,
    output logic        [     CYC_W-1:0] time_pln_ppdu_cycles,
    output logic        [PSDU_LEN_W-1:0] time_pln_psdu_padded,

    // Air-time unit
    output logic    agg_at_req_valid,
    input  logic    at_agg_req_ready,
    output at_req_t agg_at_req,
    input  logic    at_agg_rsp_valid,
    input  at_rsp_t at_agg_rsp
);

  localparam int unsigned PPDU_MAX_CYC = PPDU_MAX_US * CYC_PER_US;
  localparam int unsigned CONTROL_QUERIES = 4;
  localparam int unsigned FIT_QUERIES = 3;
  localparam int unsigned PSDU_QUERIES = 1;
  localparam int unsigned LEN_W = PSDU_LEN_W;

  time_phase_e             phase_q;
  logic        [      2:0] sent_q;
  logic        [      2:0] got_q;
  logic        [      2:0] sent;
  logic        [      2:0] got;
  logic        [      2:0] phase_count;
  logic        [CYC_W-1:0] resp_cyc_q;
  logic        [CYC_W-1:0] rts_cyc_q;
  logic        [CYC_W-1:0] cts_cyc_q;
  logic        [CYC_W-1:0] txop_cyc;
  logic        [CYC_W-1:0] budget_plain;
  logic        [CYC_W-1:0] budget_rts;
  nonht_rate_e             resp_rate;

  // Count queries afresh in each phase
  assign sent = (pln_time_phase == phase_q) ? sent_q : '0;
  assign got  = (pln_time_phase == phase_q) ? got_q : '0;

  always_comb begin
    unique case (pln_time_phase)
      TIME_CONTROL: phase_count = 3'(CONTROL_QUERIES);
      TIME_FIT: phase_count = 3'(FIT_QUERIES);
      TIME_PSDU: phase_count = 3'(PSDU_QUERIES);
      default: phase_count = '0;
    endcase
  end

  assign time_pln_done = (pln_time_phase != TIME_IDLE) && (got == phase_count);

  // Pick the response rate, the highest basic rate up to 24 Mb/s
  always_comb begin
    resp_rate = RATE_6;
    for (int unsigned r = 0; r <= 4; r++) begin
      if (reg_all_cfg.basic_rates[r]) begin
        resp_rate = nonht_rate_e'(r);
      end
    end
  end

  // Derive the time budgets. A budget of zero is a TXOP with no time left, never one without a
  // limit, so such a plan holds its first MPDU alone.
  assign txop_cyc = (pln_time_budget > CYC_W'(PPDU_MAX_CYC)) ? CYC_W'(PPDU_MAX_CYC) :
                    pln_time_budget;

  assign budget_plain = (txop_cyc > CYC_W'(SIFS_CYC) + resp_cyc_q) ?
                        txop_cyc - CYC_W'(SIFS_CYC) - resp_cyc_q : '0;
  assign budget_rts = (budget_plain > rts_cyc_q + cts_cyc_q + CYC_W'(2 * SIFS_CYC)) ?
                      budget_plain - rts_cyc_q - cts_cyc_q - CYC_W'(2 * SIFS_CYC) : '0;

  // Form the query of this step
  always_comb begin
    agg_at_req = '0;
    agg_at_req.tag = AT_TAG_W'(sent);
    agg_at_req.rate.format = FMT_NON_HT;
    agg_at_req.rate.mcs = 4'(resp_rate);
    unique case (pln_time_phase)
      TIME_CONTROL: begin
        agg_at_req.op = (sent == 3'd3) ? AT_OP_DUR_ADD : AT_OP_TIME;
        unique case (sent)
          3'd1: agg_at_req.length = LEN_W'(RTS_LEN);
          3'd2: agg_at_req.length = LEN_W'(CTS_LEN);
          default: agg_at_req.length = pln_time_vht ? LEN_W'(BA_LEN) : LEN_W'(ACK_LEN);
        endcase
        agg_at_req.cycles = CYC_W'(SIFS_CYC);
      end
      TIME_FIT: begin
        agg_at_req.op   = AT_OP_FIT;
        agg_at_req.rate = pln_time_rate;
        unique case (sent)
          3'd0: agg_at_req.cycles = budget_plain;
          3'd1: agg_at_req.cycles = budget_rts;
          default: agg_at_req.cycles = CYC_W'(PPDU_MAX_CYC);
        endcase
      end
      default: begin
        agg_at_req.op = AT_OP_TIME;
        agg_at_req.rate = pln_time_rate;
        agg_at_req.length = pln_time_length;
      end
    endcase
  end

  assign agg_at_req_valid = (pln_time_phase != TIME_IDLE) && (sent < phase_count);

  // Count queries and answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= TIME_IDLE;
      sent_q  <= '0;
      got_q   <= '0;
    end else begin
      phase_q <= pln_time_phase;
      sent_q  <= sent + ((agg_at_req_valid && at_agg_req_ready) ? 3'd1 : 3'd0);
      got_q   <= got + (at_agg_rsp_valid ? 3'd1 : 3'd0);
    end
  end

  // Keep the answers by tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_cyc_q <= '0;
      rts_cyc_q <= '0;
      cts_cyc_q <= '0;
      time_pln_duration <= '0;
      time_pln_fit_plain <= '0;
      time_pln_fit_rts <= '0;
      time_pln_fit_max <= '0;
      time_pln_ppdu_cycles <= '0;
      time_pln_psdu_padded <= '0;
    end else if (at_agg_rsp_valid) begin
      unique case (pln_time_phase)
        TIME_CONTROL: begin
          unique case (at_agg_rsp.tag[1:0])
            2'd0: resp_cyc_q <= at_agg_rsp.ppdu_cycles;
            2'd1: rts_cyc_q <= at_agg_rsp.ppdu_cycles;
            2'd2: cts_cyc_q <= at_agg_rsp.ppdu_cycles;
            default: time_pln_duration <= at_agg_rsp.duration_us;
          endcase
        end
        TIME_FIT: begin
          unique case (at_agg_rsp.tag[1:0])
            2'd0: time_pln_fit_plain <= at_agg_rsp.fit_length;
            2'd1: time_pln_fit_rts <= at_agg_rsp.fit_length;
            default: time_pln_fit_max <= at_agg_rsp.fit_length;
          endcase
        end
        TIME_PSDU: begin
          time_pln_ppdu_cycles <= at_agg_rsp.ppdu_cycles;
          time_pln_psdu_padded <= at_agg_rsp.psdu_padded;
        end
        default: begin
        end
      endcase
    end
  end

endmodule
