// Plan MPDUs on air

module clm_tx_plan_air
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Plan records
    input logic                    str_air_rec_valid,
    input ac_e                     str_air_rec_ac,
    input logic [PLAN_INDEX_W-1:0] str_air_rec_slot,
    input logic [       WIN_W-1:0] str_air_rec_index,

    // PPDU start and end
    input logic   str_air_start_valid,
    input ac_e    str_air_start_ac,
    input queue_t str_air_start_txq,
    input logic   str_air_end_valid,

    // MPDUs of the PPDU on air, by window index
    output logic                  str_tba_air_valid,
    output queue_t                str_tba_air_txq,
    output logic   [WIN_SIZE-1:0] str_tba_air_mask
);

  logic   [  AC_NUM-1:0][WIN_SIZE-1:0] member_q;
  logic                                air_valid_q;
  queue_t                              air_txq_q;
  logic   [WIN_SIZE-1:0]               air_mask_q;

  // Mark the window index of each MPDU written to a plan. The first record of a plan clears the
  // marks of the plan before, and only a ring plan, which holds one frame, writes it again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_q <= '0;
    end else if (str_air_rec_valid) begin
      if (str_air_rec_slot == '0) begin
        member_q[str_air_rec_ac] <= '0;
      end
      member_q[str_air_rec_ac][str_air_rec_index] <= 1'b1;
    end
  end

  // Name the MPDUs the PPDU on air carries, from its start until the framer has reported every
  // one of them. The scoreboard's lifetime sweep leaves them to their reports and answer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      air_valid_q <= 1'b0;
      air_txq_q   <= '0;
      air_mask_q  <= '0;
    end else if (str_air_start_valid) begin
      air_valid_q <= 1'b1;
      air_txq_q   <= str_air_start_txq;
      air_mask_q  <= member_q[str_air_start_ac];
    end else if (str_air_end_valid) begin
      air_valid_q <= 1'b0;
    end
  end

  assign str_tba_air_valid = air_valid_q;
  assign str_tba_air_txq   = air_txq_q;
  assign str_tba_air_mask  = air_mask_q;

endmodule
