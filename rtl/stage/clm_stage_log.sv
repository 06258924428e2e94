// Staging error log and counters

module clm_stage_log
  import clm_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            tx_log_valid,
    input  stg_err_log_t                    tx_log_record,
    input  logic                            rx_log_valid,
    input  stg_err_log_t                    rx_log_record,
    output logic                            stg_reg_log_valid,
    input  logic                            reg_stg_log_ready,
    output stg_err_log_t                    stg_reg_log,
    output logic         [            15:0] stg_reg_corrected_count,
    output logic         [            15:0] stg_reg_uncorrectable_count,
    output logic         [            15:0] stg_reg_lost_count,
    output logic         [STG_REG_EV_W-1:0] stg_reg_event,
    output stg_ecc_event_t                  stg_reg_ecc_event
);

  localparam int unsigned LOG_DEPTH = 4;
  localparam int unsigned COUNT_MAX = 65535;

  logic                tx_ready;
  logic                rx_ready;
  logic                tx_head_valid;
  logic                rx_head_valid;
  stg_err_log_t        tx_head;
  stg_err_log_t        rx_head;
  logic                tx_pop;
  logic                rx_pop;
  logic         [ 2:0] tx_count;
  logic         [ 2:0] rx_count;
  logic         [ 1:0] corrected_events;
  logic         [ 1:0] uncorrectable_events;
  logic         [ 1:0] lost_events;
  logic         [15:0] corrected_q;
  logic         [15:0] uncorrectable_q;
  logic         [15:0] lost_q;
  logic                event_q;
  stg_ecc_event_t      ecc_event_q;

  // Hold each buffer's events in its own queue
  clm_fifo #(
      .WIDTH($bits(stg_err_log_t)),
      .DEPTH(LOG_DEPTH)
  ) u_tx_log (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tx_log_valid),
      .in_ready(tx_ready),
      .in_data(tx_log_record),
      .out_valid(tx_head_valid),
      .out_ready(tx_pop),
      .out_data(tx_head),
      .count(tx_count)
  );

  clm_fifo #(
      .WIDTH($bits(stg_err_log_t)),
      .DEPTH(LOG_DEPTH)
  ) u_rx_log (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rx_log_valid),
      .in_ready(rx_ready),
      .in_data(rx_log_record),
      .out_valid(rx_head_valid),
      .out_ready(rx_pop),
      .out_data(rx_head),
      .count(rx_count)
  );

  // Offer transmit events first
  assign stg_reg_log_valid = tx_head_valid || rx_head_valid;
  assign stg_reg_log = tx_head_valid ? tx_head : rx_head;
  assign tx_pop = reg_stg_log_ready && tx_head_valid;
  assign rx_pop = reg_stg_log_ready && !tx_head_valid && rx_head_valid;

  // Count events, saturating
  assign corrected_events = 2'(tx_log_valid && !tx_log_record.uncorrectable) +
                            2'(rx_log_valid && !rx_log_record.uncorrectable);
  assign uncorrectable_events = 2'(tx_log_valid && tx_log_record.uncorrectable) +
                                2'(rx_log_valid && rx_log_record.uncorrectable);
  assign lost_events = 2'(tx_log_valid && !tx_ready) + 2'(rx_log_valid && !rx_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_q <= '0;
      uncorrectable_q <= '0;
      lost_q <= '0;
      event_q <= 1'b0;
      ecc_event_q <= '0;
    end else begin
      if (corrected_events != '0) begin
        corrected_q <= (32'(corrected_q) + 32'(corrected_events) > COUNT_MAX) ? 16'(COUNT_MAX)
                                                                            : corrected_q + 16'(corrected_events);
      end
      if (uncorrectable_events != '0) begin
        uncorrectable_q <= (32'(uncorrectable_q) + 32'(uncorrectable_events) > COUNT_MAX) ?
            16'(COUNT_MAX) : uncorrectable_q + 16'(uncorrectable_events);
      end
      if (lost_events != '0) begin
        lost_q <= (32'(lost_q) + 32'(lost_events) > COUNT_MAX) ? 16'(COUNT_MAX)
                                                              : lost_q + 16'(lost_events);
      end
      event_q <= (uncorrectable_events != '0);
      ecc_event_q <= '{
          tx_corrected: tx_log_valid && !tx_log_record.uncorrectable,
          tx_uncorrectable: tx_log_valid && tx_log_record.uncorrectable,
          rx_corrected: rx_log_valid && !rx_log_record.uncorrectable,
          rx_uncorrectable: rx_log_valid && rx_log_record.uncorrectable,
          log_lost: lost_events != '0
      };
    end
  end

  assign stg_reg_corrected_count = corrected_q;
  assign stg_reg_uncorrectable_count = uncorrectable_q;
  assign stg_reg_lost_count = lost_q;
  assign stg_reg_event = STG_REG_EV_W'(event_q) << STG_REG_EV_ECC_UNCORR;
  assign stg_reg_ecc_event = ecc_event_q;

endmodule
