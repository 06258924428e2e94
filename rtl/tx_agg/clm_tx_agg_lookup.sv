// Control-frame address lookup

module clm_tx_agg_lookup
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control frames from channel access
    input  logic        ca_agg_ctrl_valid,
    input  ctrl_frame_t ca_agg_ctrl,
    input  sess_hold_t  reg_lku_sess_hold,
    input  logic        frm_lku_ctrl_ready,
    output logic        lku_agg_ctrl_hold,
    output ctrl_frame_t lku_frm_ctrl,

    // Station table read through the planner
    output logic                  agg_pln_lookup_valid,
    output logic [     STA_W-1:0] agg_pln_lookup_station,
    input  logic                  pln_agg_lookup_ready,
    input  logic                  pln_agg_tbl_rd_valid,
    input  logic [TBL_DATA_W-1:0] pln_agg_tbl_rd_data,

    // Register read answers
    output logic                  agg_reg_tbl_rd_valid,
    output logic [TBL_DATA_W-1:0] agg_reg_tbl_rd_data
);

  localparam int unsigned STA_ADDR_LSB = $bits(sta_entry_t) - 2 - 48;

  logic             lookup_offered;
  logic             lookup_start;
  logic             lookup_issue;
  logic             lookup_req_q;
  logic             lookup_wait_q;
  logic             lookup_done_q;
  logic [STA_W-1:0] lookup_station_q;
  logic [     47:0] lookup_ra_q;
  logic             lookup_held_q;

  // Address every control frame from channel access to the station it names. Channel access
  // may withdraw the offer when the medium turns busy, so a withdrawn lookup is dropped and
  // repeated when the frame is offered again. An unwritten station gives a zero RA.
  always_comb begin
    lku_frm_ctrl = ca_agg_ctrl;
    lku_frm_ctrl.ra = lookup_ra_q;
    lku_frm_ctrl.held = ca_agg_ctrl.held || lookup_held_q;
  end

  assign lookup_offered = ca_agg_ctrl_valid;
  assign lku_agg_ctrl_hold = !lookup_done_q;
  assign lookup_start = lookup_offered && !lookup_req_q && !lookup_wait_q && !lookup_done_q;
  assign lookup_issue = lookup_req_q && pln_agg_lookup_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_req_q  <= 1'b0;
      lookup_wait_q <= 1'b0;
      lookup_done_q <= 1'b0;
    end else begin
      if (lookup_start) begin
        lookup_req_q <= 1'b1;
      end else if (lookup_issue) begin
        lookup_req_q <= 1'b0;
      end
      lookup_wait_q <= lookup_issue;
      if (lookup_wait_q) begin
        lookup_done_q <= lookup_offered;
      end else if (lookup_done_q && (!lookup_offered || frm_lku_ctrl_ready)) begin
        lookup_done_q <= 1'b0;
      end
    end
  end

  // Capture the station index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_station_q <= '0;
    end else if (lookup_start) begin
      lookup_station_q <= ca_agg_ctrl.station;
    end
  end

  // Note a session write held against the session of an RTS or BlockAckReq while it waits
  // here. The hold can start and end within the lookup, so the framer would not see it at the
  // take.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_held_q <= 1'b0;
    end else if (lookup_start) begin
      lookup_held_q <= sess_held(reg_lku_sess_hold, ca_agg_ctrl.txq);
    end else if (lookup_offered) begin
      lookup_held_q <= lookup_held_q || sess_held(reg_lku_sess_hold, ca_agg_ctrl.txq);
    end
  end

  // Capture the station address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_ra_q <= '0;
    end else if (lookup_wait_q) begin
      lookup_ra_q <= pln_agg_tbl_rd_data[STA_ADDR_LSB+:48];
    end
  end

  assign agg_pln_lookup_valid = lookup_req_q;
  assign agg_pln_lookup_station = lookup_station_q;

  // Separate register answers from lookups
  assign agg_reg_tbl_rd_valid = pln_agg_tbl_rd_valid && !lookup_wait_q;
  assign agg_reg_tbl_rd_data = pln_agg_tbl_rd_data;

endmodule
