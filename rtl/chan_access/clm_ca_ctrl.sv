// RTS and BlockAckReq frames of channel access

module clm_ca_ctrl
  import clm_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] basic_rates,
    input logic [47:0] own_addr,

    // BlockAckReq from the scoreboard
    input  logic     tba_ca_bar_valid,
    input  bar_req_t tba_ca_bar,
    output logic     ca_tba_bar_ready,

    // Exchange
    input ac_e                   exchange_ac,
    input plan_info_t            exchange_plan,
    input logic                  exchange_plan_valid,
    input logic                  win,
    input logic                  use_rts,
    input logic                  rts_wait,
    input logic                  rts_match,
    input logic       [US_W-1:0] rts_duration,
    input logic                  bar_offered,
    input logic                  bar_sent,
    input logic                  bar_returned,
    input logic                  bar_done,
    input logic                  merge_valid,
    input queue_t                merge_txq,
    input logic       [SN_W-1:0] merge_ssn,
    input logic                  fence_valid,
    input queue_t                fence_txq,
    input sess_hold_t            reg_ca_sess_hold,

    // Pending requests and the frame to send
    output logic        [AC_NUM-1:0] bar_pending,
    output logic        [AC_NUM-1:0] bar_contend,
    output logic                     merge_cleared,
    output logic                     bar_first,
    output bar_req_t                 exchange_bar,
    output nonht_rate_e              control_rate,
    output ctrl_frame_t              ca_agg_ctrl
);

  localparam int unsigned SIFS_US = SIFS_CYC / CYC_PER_US;

  // Compressed block-ack times in microseconds per non-HT rate
  localparam logic [7:0] BA_US[8] = '{68, 52, 44, 36, 32, 28, 28, 28};

  logic                     running_q;
  logic        [AC_NUM-1:0] bar_pending_q;
  logic        [AC_NUM-1:0] bar_turn_q;
  bar_req_t    [AC_NUM-1:0] bar_q;
  logic        [AC_NUM-1:0] answered;
  logic        [AC_NUM-1:0] fence_match;
  logic        [AC_NUM-1:0] fenced;
  logic        [AC_NUM-1:0] bar_fenced_q;
  logic        [AC_NUM-1:0] bar_held;
  logic        [AC_NUM-1:0] bar_owned;
  logic        [AC_NUM-1:0] dropped;
  logic                     taken_fenced;
  ctrl_frame_t              ctrl_q;
  logic                     unused_fields;

  // Pick the lowest basic rate for RTS and BlockAckReq
  always_comb begin
    control_rate = RATE_6;
    for (int r = 7; r >= 0; r--) begin
      if (basic_rates[r]) begin
        control_rate = nonht_rate_e'(r);
      end
    end
  end

  // Open the port one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Hold one BlockAckReq per category
  assign ca_tba_bar_ready = running_q && !bar_pending_q[tba_ca_bar.ac];

  // Withdraw a BlockAckReq once a block ack of its session starts at or past its SSN, modulo
  // 4,096, and one of a session whose entry is written. A block ack with an earlier SSN shows
  // that the peer still holds MPDUs behind a drop, so the request is still sent. A request
  // offered or handed to the framer at the write stays until its exchange ends, and is dropped
  // when it returns to contention, because it must not contend again.
  always_comb begin
    for (int c = 0; c < AC_NUM; c++) begin
      logic [SN_W-1:0] distance;
      distance = merge_ssn - bar_q[c].ssn;
      answered[c] = bar_pending_q[c] && merge_valid && (merge_txq == bar_q[c].txq) &&
          !distance[SN_W-1];
      bar_owned[c] = (bar_offered || bar_sent) && (exchange_ac == ac_e'(c));
      fence_match[c] = bar_pending_q[c] && fence_valid && (fence_txq == bar_q[c].txq);
      fenced[c] = fence_match[c] && !bar_owned[c];
      dropped[c] = bar_returned && (exchange_ac == ac_e'(c)) && (bar_fenced_q[c] || fence_match[c]);
    end
  end

  // Keep a request out of contention while a write of its session entry is held. The hold
  // lasts until the scoreboard has taken the write, so a request that the framer gives back
  // under the hold is cleared by the write before it can win again. One of a write that the
  // register port refuses contends again once the hold ends.
  always_comb begin
    for (int c = 0; c < AC_NUM; c++) begin
      bar_held[c] = sess_held(reg_ca_sess_hold, bar_q[c].txq);
    end
  end

  assign bar_contend = bar_pending_q & ~bar_held;

  assign merge_cleared = (answered != '0);

  // Drop a request handed over in the cycle of a write of its session entry. The scoreboard
  // steps its setup count only after that cycle, so the request still looks current there.
  assign taken_fenced = fence_valid && (fence_txq == tba_ca_bar.txq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_pending_q <= '0;
    end else begin
      for (int c = 0; c < AC_NUM; c++) begin
        if (tba_ca_bar_valid && ca_tba_bar_ready && (tba_ca_bar.ac == ac_e'(c))) begin
          bar_pending_q[c] <= !taken_fenced;
        end else if (bar_done && (exchange_ac == ac_e'(c))) begin
          bar_pending_q[c] <= 1'b0;
        end else if (answered[c] || fenced[c] || dropped[c]) begin
          bar_pending_q[c] <= 1'b0;
        end
      end
    end
  end

  // Mark a request the framer holds at a write of its session entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_fenced_q <= '0;
    end else begin
      for (int c = 0; c < AC_NUM; c++) begin
        if (tba_ca_bar_valid && ca_tba_bar_ready && (tba_ca_bar.ac == ac_e'(c))) begin
          bar_fenced_q[c] <= 1'b0;
        end else if (fence_match[c] && bar_owned[c]) begin
          bar_fenced_q[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tba_ca_bar_valid && ca_tba_bar_ready) begin
      bar_q[tba_ca_bar.ac] <= tba_ca_bar;
    end
  end

  assign bar_pending  = bar_pending_q;
  assign exchange_bar = bar_q[exchange_ac];

  // Send a waiting plan ahead of a BlockAckReq when the category's last win sent one, so that
  // peers which stop answering cannot keep the category's data off the air with their requests
  assign bar_first = bar_contend[exchange_ac] && !(bar_turn_q[exchange_ac] && exchange_plan_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_turn_q <= '0;
    end else if (win) begin
      bar_turn_q[exchange_ac] <= bar_first;
    end
  end

  // Build RTS and BlockAckReq frames
  always_ff @(posedge clk) begin
    if (win && bar_first) begin
      ctrl_q <= '0;
      ctrl_q.kind <= CTRL_BAR;
      ctrl_q.txvector.rate.format <= FMT_NON_HT;
      ctrl_q.txvector.rate.mcs <= 4'(control_rate);
      ctrl_q.txvector.rate.bw <= BW_20;
      ctrl_q.txvector.psdu_length <= PSDU_LEN_W'(BAR_LEN);
      ctrl_q.duration_us <= 16'(SIFS_US) + 16'(BA_US[3'(control_rate)]);
      ctrl_q.station <= exchange_bar.station;
      ctrl_q.ta <= own_addr;
      ctrl_q.tid <= exchange_bar.tid;
      ctrl_q.ssn <= exchange_bar.ssn;
      ctrl_q.txq <= exchange_bar.txq;
    end else if (win && use_rts) begin
      ctrl_q <= '0;
      ctrl_q.kind <= CTRL_RTS;
      ctrl_q.station <= exchange_plan.station;
      ctrl_q.txvector.rate.format <= FMT_NON_HT;
      ctrl_q.txvector.rate.mcs <= 4'(control_rate);
      ctrl_q.txvector.rate.bw <= exchange_plan.txvector.rate.bw;
      ctrl_q.txvector.psdu_length <= PSDU_LEN_W'(RTS_LEN);
      ctrl_q.txvector.tx_power <= exchange_plan.txvector.tx_power;
      ctrl_q.ta <= own_addr;
      ctrl_q.duration_us <= rts_duration + exchange_plan.duration_us;
      ctrl_q.txq <= exchange_plan.txq;
    end else if (rts_wait && rts_match) begin
      ctrl_q.duration_us <= rts_duration + exchange_plan.duration_us;
      ctrl_q.txq <= exchange_plan.txq;
    end
  end

  assign ca_agg_ctrl   = ctrl_q;

  // Leave the plan fields that only the data PPDU uses
  assign unused_fields = ^exchange_plan;

endmodule
