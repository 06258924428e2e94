// Plan MPDUs on air

module clm_tx_plan_air
  import clm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Plan records and plan ends
    input logic             str_air_rec_valid,
    input ac_e              str_air_rec_ac,
    input logic [WIN_W-1:0] str_air_rec_index,
    input logic             str_air_done_valid,
    input ac_e              str_air_done_ac,
    input logic             str_air_disc_valid,
    input ac_e              str_air_disc_ac,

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

  // Mark the window index of each MPDU written to a plan, until the buffer empties. A plan's
  // records are written only once its buffer is vacant.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_q <= '0;
    end else begin
      if (str_air_done_valid) begin
        member_q[str_air_done_ac] <= '0;
      end
      if (str_air_disc_valid) begin
        member_q[str_air_disc_ac] <= '0;
      end
      if (str_air_rec_valid) begin
        member_q[str_air_rec_ac][str_air_rec_index] <= 1'b1;
      end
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
