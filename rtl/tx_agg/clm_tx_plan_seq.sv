// Planner sequencer

module clm_tx_plan_seq
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request and tables
    input logic pln_seq_start,
    input logic pln_seq_session,
    input logic pln_seq_session_known,
    input logic pln_seq_station_valid,
    input logic pln_seq_time_done,

    // Retry stream
    input logic tba_agg_plan_req_ready,
    input logic pln_seq_retry_valid,
    input logic pln_seq_retry_last,
    input logic pln_seq_room_empty,
    input logic pln_seq_stop,

    // Descriptor stream
    input logic dma_pln_desc_req_ready,
    input logic pln_seq_beat_valid,
    input logic pln_seq_beat_last,
    input logic pln_seq_beat_error,
    input logic pln_seq_trim,
    input logic pln_seq_fault,
    input logic pln_seq_fault_drop,
    input logic pln_seq_burst_short,
    input logic pln_seq_burst_more,
    input logic pln_seq_open_start,
    input logic pln_seq_open_valid,
    input logic pln_seq_station_known,
    input logic pln_seq_station_read,

    // Close
    input logic       pln_seq_drop_wait,
    input logic       pln_seq_ring_retry,
    input logic       pln_seq_ring_lost,
    input logic       pln_seq_given_up,
    input logic [6:0] pln_seq_count,

    output pl_state_e seq_pln_state
);

  pl_state_e state_q;
  pl_state_e state_next;

  // Step the planner
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      PL_IDLE: begin
        if (pln_seq_start) begin
          state_next = PL_TABLES;
        end
      end
      PL_TABLES: begin
        if (pln_seq_session && !pln_seq_session_known) begin
          state_next = PL_DONE;
        end else begin
          state_next = pln_seq_session ? PL_STATION : PL_RETRY_REQ;
        end
      end
      PL_STATION: begin
        state_next = pln_seq_station_valid ? PL_AT_TIMES : PL_DONE;
      end
      PL_AT_TIMES: begin
        if (pln_seq_time_done) begin
          state_next = pln_seq_session ? PL_AT_FITS : PL_CLOSE;
        end
      end
      PL_AT_FITS: begin
        if (pln_seq_time_done) begin
          state_next = PL_RETRY_REQ;
        end
      end
      PL_RETRY_REQ: begin
        if (tba_agg_plan_req_ready) begin
          state_next = PL_RETRY;
        end
      end
      PL_RETRY: begin
        if (pln_seq_retry_valid && pln_seq_retry_last) begin
          if (pln_seq_session) begin
            state_next = (pln_seq_room_empty || pln_seq_stop) ? PL_CLOSE : PL_NEW_REQ;
          end else begin
            state_next = pln_seq_given_up ? PL_DONE : PL_NEW_REQ;
          end
        end
      end
      PL_NEW_REQ: begin
        if (dma_pln_desc_req_ready) begin
          state_next = PL_NEW;
        end
      end
      PL_NEW: begin
        if (pln_seq_beat_valid && pln_seq_beat_last) begin
          if (pln_seq_trim || pln_seq_stop || (pln_seq_beat_error && !pln_seq_fault_drop) ||
              (pln_seq_fault && !pln_seq_fault_drop) ||
              pln_seq_burst_short ||
              pln_seq_burst_more ||
              (!pln_seq_session && (pln_seq_open_start || pln_seq_open_valid))) begin
            state_next = (pln_seq_session || !(pln_seq_station_known || pln_seq_station_read)) ?
                PL_CLOSE : PL_STATION;
          end else begin
            state_next = pln_seq_given_up ? PL_DONE : PL_NEW_REQ;
          end
        end
      end
      PL_CLOSE: begin
        if (pln_seq_drop_wait) begin
          state_next = PL_CLOSE;
        end else if (pln_seq_ring_retry && !pln_seq_station_known) begin
          state_next = pln_seq_ring_lost ? PL_DONE : PL_CLOSE;
        end else begin
          state_next = ((pln_seq_count == '0) && !pln_seq_open_valid) ? PL_DONE : PL_AT_PSDU;
        end
      end
      PL_AT_PSDU: begin
        if (pln_seq_time_done) begin
          state_next = PL_DONE;
        end
      end
      default: begin
        state_next = PL_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PL_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  assign seq_pln_state = state_q;

endmodule
