// Response generator

module clm_resp
  import clm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t reg_all_cfg,

    // PHY indications
    input logic phy_mac_rxstart,

    // Receive deaggregator
    input logic         dag_rsp_rxend_valid,
    input rx_end_info_t dag_rsp_rxend,
    input logic         dag_rsp_nav_valid,
    input nav_update_t  dag_rsp_nav,

    // Air-time unit
    output logic    rsp_at_req_valid,
    output at_req_t rsp_at_req,
    input  logic    at_rsp_req_ready,
    input  logic    at_rsp_rsp_valid,
    input  at_rsp_t at_rsp_rsp,
    input  logic    at_rsp_rsp_error,

    // Receive reorder engine
    output logic              rsp_ror_ba_req_valid,
    output logic [SESS_W-1:0] rsp_ror_ba_req_session,
    input  logic              ror_rsp_ba_valid,
    input  logic [  SN_W-1:0] ror_rsp_ba_ssn,
    input  logic [      63:0] ror_rsp_ba_bitmap,

    // Transmit framer
    output logic        rsp_agg_ctrl_valid,
    output ctrl_frame_t rsp_agg_ctrl,
    input  logic        agg_rsp_ctrl_ready,

    // Channel access
    output logic rsp_ca_nav_busy,
    output logic rsp_ca_resp_busy,

    // Counter events
    output logic [RSP_EV_W-1:0] rsp_reg_event
);

  localparam int unsigned RATES = 8;
  localparam int unsigned VHT_MCS = 10;
  localparam int unsigned SIFS_US = SIFS_CYC / CYC_PER_US;
  localparam logic [AT_TAG_W-1:0] RESP_TAG = '0;

  // Non-HT reference rate of each VHT-MCS with the same modulation and coding
  localparam logic [2:0] VHT_REFERENCE[VHT_MCS] = '{
      3'(RATE_6),
      3'(RATE_12),
      3'(RATE_18),
      3'(RATE_24),
      3'(RATE_36),
      3'(RATE_48),
      3'(RATE_54),
      3'(RATE_54),
      3'(RATE_54),
      3'(RATE_54)
  };

  typedef enum logic [1:0] {
    RESP_IDLE,
    RESP_TIME,
    RESP_WAIT,
    RESP_SEND
  } resp_state_e;

  resp_state_e                   state_q;
  rx_end_info_t                  info;
  logic                          want_ba;
  logic                          want_ack;
  logic                          want_cts;
  logic                          start;
  logic                          cts_blocked;
  ctrl_kind_e                    kind;
  logic         [           2:0] reference_rate;
  logic         [           2:0] response_rate;
  logic                          below_found;
  logic         [PSDU_LEN_W-1:0] response_length;
  logic         [          15:0] duration_less_sifs;
  logic         [     CYC_W-1:0] extra_cycles;

  logic                          nav_busy;

  ctrl_frame_t                   frame_q;
  logic         [    SESS_W-1:0] session_q;
  logic         [     CYC_W-1:0] extra_q;
  logic                          time_done_q;
  logic                          bitmap_done_q;
  logic                          ba_req_q;
  logic                          cts_drop;
  logic                          send_take;
  logic                          ba_answer;
  logic         [  RSP_EV_W-1:0] event_q;

  assign info = dag_rsp_rxend;

  // Choose the response at receive end. A receive error code does not
  // matter here, because the summary flags count only MPDUs whose FCS was
  // good before the error.
  assign want_ba = info.sess_hit && (info.ba_needed || info.bar_to_us);
  assign want_ack = !want_ba && info.ack_needed;
  assign want_cts = !want_ba && !want_ack && info.rts_to_us;
  assign cts_blocked = want_cts && nav_busy;
  assign start = dag_rsp_rxend_valid && (state_q == RESP_IDLE) &&
                 (want_ba || want_ack || (want_cts && !cts_blocked));

  always_comb begin
    kind = CTRL_CTS;
    response_length = PSDU_LEN_W'(CTS_LEN);
    if (want_ba) begin
      kind = CTRL_BA;
      response_length = PSDU_LEN_W'(BA_LEN);
    end else if (want_ack) begin
      kind = CTRL_ACK;
      response_length = PSDU_LEN_W'(ACK_LEN);
    end
  end

  // Find the non-HT reference rate of the received PPDU
  always_comb begin
    if (info.rxvector.rate.format == FMT_NON_HT) begin
      reference_rate = info.rxvector.rate.mcs[2:0];
    end else if (info.rxvector.rate.mcs < 4'(VHT_MCS)) begin
      reference_rate = VHT_REFERENCE[info.rxvector.rate.mcs];
    end else begin
      reference_rate = 3'(RATE_54);
    end
  end

  // Lower it to the highest basic rate not above, else the lowest basic rate
  always_comb begin
    response_rate = 3'(RATE_6);
    below_found   = 1'b0;
    for (int r = 0; r < RATES; r++) begin
      if (reg_all_cfg.basic_rates[r] && (3'(r) <= reference_rate)) begin
        response_rate = 3'(r);
        below_found   = 1'b1;
      end
    end
    if (!below_found) begin
      for (int r = RATES - 1; r >= 0; r--) begin
        if (reg_all_cfg.basic_rates[r]) begin
          response_rate = 3'(r);
        end
      end
    end
  end

  // Take SIFS from the received Duration, never below zero
  assign duration_less_sifs = (info.duration > 16'(SIFS_US)) ? info.duration - 16'(SIFS_US) : '0;
  assign extra_cycles = (CYC_W'(duration_less_sifs) << 8) + (CYC_W'(duration_less_sifs) << 6);

  // Take the bitmap answer as soon as it comes, also before the air-time request is taken
  assign ba_answer = ror_rsp_ba_valid && ((state_q == RESP_TIME) || (state_q == RESP_WAIT));

  // Step the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RESP_IDLE;
      time_done_q <= 1'b0;
      bitmap_done_q <= 1'b0;
      ba_req_q <= 1'b0;
    end else begin
      ba_req_q <= start && want_ba;
      case (state_q)
        RESP_IDLE: begin
          if (start) begin
            state_q <= RESP_TIME;
            time_done_q <= 1'b0;
            bitmap_done_q <= !want_ba;
          end
        end
        RESP_TIME: begin
          if (ba_answer) begin
            bitmap_done_q <= 1'b1;
          end
          if (at_rsp_req_ready) begin
            state_q <= RESP_WAIT;
          end
        end
        RESP_WAIT: begin
          if (at_rsp_rsp_valid && (at_rsp_rsp.tag == RESP_TAG)) begin
            time_done_q <= 1'b1;
          end
          if (ba_answer) begin
            bitmap_done_q <= 1'b1;
          end
          if (time_done_q && bitmap_done_q) begin
            state_q <= RESP_SEND;
          end
        end
        default: begin
          if (send_take || cts_drop) begin
            state_q <= RESP_IDLE;
          end
        end
      endcase
    end
  end

  // Hold the frame fields
  always_ff @(posedge clk) begin
    if (start) begin
      frame_q <= '0;
      frame_q.kind <= kind;
      frame_q.txvector.rate.format <= FMT_NON_HT;
      frame_q.txvector.rate.mcs <= 4'(response_rate);
      frame_q.txvector.rate.bw <= BW_20;
      frame_q.txvector.apep_length <= 20'(response_length);
      frame_q.txvector.psdu_length <= response_length;
      frame_q.txvector.sifs_start <= 1'b1;
      frame_q.ra <= info.ta;
      frame_q.ta <= reg_all_cfg.own_addr;
      frame_q.tid <= info.tid;
      session_q <= info.session;
      extra_q <= extra_cycles;
    end
    if ((state_q == RESP_WAIT) && at_rsp_rsp_valid && (at_rsp_rsp.tag == RESP_TAG)) begin
      frame_q.duration_us <= at_rsp_rsp_error ? '0 : at_rsp_rsp.duration_us;
    end
    if (ba_answer) begin
      frame_q.ssn <= ror_rsp_ba_ssn;
      frame_q.bitmap <= ror_rsp_ba_bitmap;
    end
  end

  // Ask for the Duration and the bitmap
  always_comb begin
    rsp_at_req = '0;
    rsp_at_req.op = AT_OP_DUR_SUB;
    rsp_at_req.tag = RESP_TAG;
    rsp_at_req.rate = frame_q.txvector.rate;
    rsp_at_req.length = frame_q.txvector.psdu_length;
    rsp_at_req.cycles = extra_q;
  end

  assign rsp_at_req_valid = (state_q == RESP_TIME);
  assign rsp_ror_ba_req_valid = ba_req_q;
  assign rsp_ror_ba_req_session = session_q;

  // Hand the frame to the framer, dropping a CTS once the NAV is set. CCA
  // is not checked, because the standard conditions a CTS on the NAV alone.
  assign cts_drop = (state_q == RESP_SEND) && (frame_q.kind == CTRL_CTS) && nav_busy;
  assign rsp_agg_ctrl_valid = (state_q == RESP_SEND) && !cts_drop;
  assign rsp_agg_ctrl = frame_q;
  assign send_take = rsp_agg_ctrl_valid && agg_rsp_ctrl_ready;

  // Keep the NAV
  clm_resp_nav u_nav (
      .clk                (clk),
      .rst_n              (rst_n),
      .dag_rsp_nav_valid  (dag_rsp_nav_valid),
      .dag_rsp_nav        (dag_rsp_nav),
      .dag_rsp_rxend_valid(dag_rsp_rxend_valid),
      .nav_cts_rate       (response_rate),
      .phy_mac_rxstart    (phy_mac_rxstart),
      .nav_busy           (nav_busy)
  );

  assign rsp_ca_nav_busy  = nav_busy;
  assign rsp_ca_resp_busy = (state_q != RESP_IDLE);

  // Count responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= '0;
      event_q[RSP_EV_ACK] <= send_take && (frame_q.kind == CTRL_ACK);
      event_q[RSP_EV_CTS] <= send_take && (frame_q.kind == CTRL_CTS);
      event_q[RSP_EV_BA] <= send_take && (frame_q.kind == CTRL_BA);
      event_q[RSP_EV_CTS_NAV] <= (dag_rsp_rxend_valid && cts_blocked) || cts_drop;
    end
  end

  assign rsp_reg_event = event_q;

endmodule
