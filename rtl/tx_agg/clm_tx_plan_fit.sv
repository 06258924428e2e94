// Planner limit checks

module clm_tx_plan_fit
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
(
    // Limits of the plan
    input logic [          15:0] pln_fit_rts_threshold,
    input logic [PSDU_LEN_W-1:0] pln_fit_plain,
    input logic [PSDU_LEN_W-1:0] pln_fit_rts,
    input logic [PSDU_LEN_W-1:0] pln_fit_max,
    input logic [PSDU_LEN_W-1:0] pln_fit_ampdu_limit,
    input logic [MPDU_LEN_W-1:0] pln_fit_mpdu_limit,
    input logic [           6:0] pln_fit_count_limit,
    input logic                  pln_fit_session,
    input logic                  pln_fit_amsdu,

    // Plan so far
    input logic                  pln_fit_alone,
    input logic [PSDU_LEN_W-1:0] pln_fit_ampdu_len,
    input logic [           6:0] pln_fit_count,
    input logic [       WIN_W:0] pln_fit_new_count,
    input logic [       WIN_W:0] pln_fit_room_count,
    input logic                  pln_fit_open_valid,
    input logic [MPDU_LEN_W-1:0] pln_fit_open_len,
    input logic [           1:0] pln_fit_open_pad,
    input logic [           3:0] pln_fit_open_descs,

    // Candidates
    input  logic [MPDU_LEN_W-1:0] pln_fit_single_len,
    input  logic [PSDU_LEN_W-1:0] pln_fit_single_sub,
    input  logic [MPDU_LEN_W-1:0] pln_fit_grow_add,
    input  logic                  pln_fit_msdu_huge,
    input  logic [           3:0] pln_fit_msdu_descs,
    input  logic [PSDU_LEN_W-1:0] pln_fit_open_sub,
    input  logic [PSDU_LEN_W-1:0] pln_fit_retry_sub,
    output logic                  fit_pln_retry_ok,
    output logic [MPDU_LEN_W-1:0] fit_pln_grown_len,
    output logic [PSDU_LEN_W-1:0] fit_pln_grown_sub,
    output logic                  fit_pln_grow_ok,
    output logic                  fit_pln_single_ok,
    output logic                  fit_pln_room_ok
);

  logic [PSDU_LEN_W-1:0] retry_total;
  logic [PSDU_LEN_W-1:0] open_sub;
  logic [PSDU_LEN_W-1:0] grown_total;
  logic [PSDU_LEN_W-1:0] single_total;

  // Check a candidate A-MPDU length against every limit
  function automatic logic fits(input logic [PSDU_LEN_W-1:0] total, input logic [6:0] mpdus,
                                input logic first_alone);
    logic time_ok;
    if (first_alone) begin
      time_ok = (total <= pln_fit_max);
    end else if (pln_fit_alone) begin
      time_ok = 1'b0;
    end else if (rts_length_above(total, pln_fit_rts_threshold)) begin
      time_ok = (total <= pln_fit_rts);
    end else begin
      time_ok = (total <= pln_fit_plain);
    end
    return time_ok && (total <= pln_fit_ampdu_limit) && (mpdus <= pln_fit_count_limit);
  endfunction

  // Check a retry
  assign retry_total = pln_fit_ampdu_len + pln_fit_retry_sub;
  assign fit_pln_retry_ok = (pln_fit_count < pln_fit_count_limit) && fits(
      retry_total, pln_fit_count + 7'd1, pln_fit_count == '0
  );

  // Size the MSDU grown into the open A-MSDU, or alone in an MPDU of its own
  assign fit_pln_grown_len = pln_fit_open_len + MPDU_LEN_W'(pln_fit_open_pad) + pln_fit_grow_add;
  assign open_sub = pln_fit_open_valid ? pln_fit_open_sub : '0;
  assign fit_pln_grown_sub = subframe_len(fit_pln_grown_len);
  assign grown_total = pln_fit_ampdu_len + fit_pln_grown_sub;
  assign single_total = pln_fit_ampdu_len + open_sub + pln_fit_single_sub;

  // Check the window room, then every limit. An MSDU of 16,384 octets or more fits no MPDU.
  assign fit_pln_room_ok = pln_fit_session ?
      ((pln_fit_new_count + (pln_fit_open_valid ? 1 : 0)) < pln_fit_room_count) :
      (!pln_fit_open_valid && (pln_fit_new_count < pln_fit_room_count));

  assign fit_pln_grow_ok = pln_fit_open_valid && pln_fit_amsdu && !pln_fit_msdu_huge &&
      ({1'b0, pln_fit_open_descs} + {1'b0, pln_fit_msdu_descs} <= 5'(MPDU_DESC_MAX)) &&
      (fit_pln_grown_len <= pln_fit_mpdu_limit) &&
      (!pln_fit_session || fits(
      grown_total, pln_fit_count + 7'd1, 1'b0
  ));

  assign fit_pln_single_ok = fit_pln_room_ok && !pln_fit_msdu_huge &&
      (pln_fit_single_len <= pln_fit_mpdu_limit) &&
      (pln_fit_msdu_descs <= 4'(MPDU_DESC_MAX)) &&
      (!pln_fit_session ||
       fits(
      single_total,
      pln_fit_count + (pln_fit_open_valid ? 7'd2 : 7'd1),
      (pln_fit_count == '0) && !pln_fit_open_valid
  ));

endmodule
