// TXOP time of channel access

module clm_ca_txop
  import clm_pkg::*;
#(
    parameter int unsigned TIME_W = 26
) (
    input logic                   clk,
    input logic                   rst_n,
    input edca_cfg_t [AC_NUM-1:0] edca,

    // Head plans
    input logic       [AC_NUM-1:0] agg_ca_plan_valid,
    input plan_info_t [AC_NUM-1:0] agg_ca_plan_info,

    // Exchange
    input logic contending,
    input logic exchange_open,
    input logic win_valid,
    input ac_e  win_ac,
    input ac_e  exchange_ac,
    input logic start_valid,

    // TXOP state and plan budgets
    output logic                         txop_on,
    output logic                         next_fits,
    output logic [AC_NUM-1:0][CYC_W-1:0] budget_cycles,
    output logic [AC_NUM-1:0]            budget_continuation
);

  localparam logic [CYC_W-1:0] CYC_MAX = '1;
  localparam logic [CYC_W-1:0] PPDU_MAX_CYC = CYC_W'(PPDU_MAX_US * CYC_PER_US);

  logic [TIME_W-1:0]             txop_left_q;
  logic                          txop_on_q;
  logic                          started_q;
  logic [ CYC_W-1:0]             next_budget_q;
  logic [AC_NUM-1:0][TIME_W-1:0] plan_need_q;
  logic [AC_NUM-1:0]             plan_valid_q;
  logic [AC_NUM-1:0][TIME_W-1:0] txop_cycles_q;
  logic [AC_NUM-1:0][ CYC_W-1:0] full_budget_q;
  logic [TIME_W-1:0]             need;

  // Precompute plan and TXOP times per category
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_need_q   <= '0;
      plan_valid_q  <= '0;
      txop_cycles_q <= '0;
      full_budget_q <= '0;
    end else begin
      plan_valid_q <= agg_ca_plan_valid;
      for (int c = 0; c < AC_NUM; c++) begin
        logic [15:0] limit_us;
        plan_need_q[c] <= TIME_W'(agg_ca_plan_info[c].ppdu_cycles) + TIME_W'(SIFS_CYC) +
            TIME_W'({agg_ca_plan_info[c].duration_us, 8'd0}) +
            TIME_W'({agg_ca_plan_info[c].duration_us, 6'd0});
        limit_us = edca[c].txop_limit_us;
        txop_cycles_q[c] <= TIME_W'({limit_us, 8'd0}) + TIME_W'({limit_us, 6'd0});
        if (limit_us == '0) begin
          full_budget_q[c] <= PPDU_MAX_CYC;
        end else if (txop_cycles_q[c] > TIME_W'(CYC_MAX)) begin
          full_budget_q[c] <= CYC_MAX;
        end else begin
          full_budget_q[c] <= CYC_W'(txop_cycles_q[c]);
        end
      end
    end
  end

  // Give the next plan of the TXOP the time left after this exchange
  always_comb begin
    for (int c = 0; c < AC_NUM; c++) begin
      budget_continuation[c] = txop_on_q && started_q && (exchange_ac == ac_e'(c)) && exchange_open;
      budget_cycles[c] = budget_continuation[c] ? next_budget_q : full_budget_q[c];
    end
  end

  // Count the TXOP down from the win
  assign need = plan_need_q[exchange_ac];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txop_left_q   <= '0;
      txop_on_q     <= 1'b0;
      started_q     <= 1'b0;
      next_budget_q <= '0;
    end else begin
      if (contending) begin
        if (win_valid) begin
          txop_left_q <= txop_cycles_q[win_ac];
          txop_on_q   <= (edca[win_ac].txop_limit_us != '0);
          started_q   <= 1'b0;
        end
      end else if (txop_left_q != '0) begin
        txop_left_q <= txop_left_q - 1'b1;
      end

      if (start_valid) begin
        started_q <= 1'b1;
        if (txop_left_q > need + TIME_W'(CYC_MAX)) begin
          next_budget_q <= CYC_MAX;
        end else if (txop_left_q > need) begin
          next_budget_q <= CYC_W'(txop_left_q - need);
        end else begin
          next_budget_q <= '0;
        end
      end
    end
  end

  // Check the next plan against the time left
  assign txop_on   = txop_on_q;
  assign next_fits = plan_valid_q[exchange_ac] && (need <= txop_left_q);

endmodule
