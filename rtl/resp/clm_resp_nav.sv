// Network allocation vector

module clm_resp_nav
  import clm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              dag_rsp_nav_valid,
    input nav_update_t       dag_rsp_nav,
    input logic              dag_rsp_rxend_valid,
    input logic        [2:0] nav_cts_rate,
    input logic              phy_mac_rxstart,

    output logic nav_busy
);

  localparam int unsigned TICK_W = $clog2(CYC_PER_US);
  localparam int unsigned RATES = 8;
  localparam int unsigned SIFS_US = 16;
  localparam int unsigned SLOT_US = 9;

  // CTS times in microseconds by non-HT rate, from the control frame time table
  localparam logic [US_W-1:0] CTS_US[RATES] = '{
      16'd44,
      16'd36,
      16'd32,
      16'd28,
      16'd28,
      16'd24,
      16'd24,
      16'd24
  };

  logic [TICK_W-1:0] tick_count_q;
  logic              tick;
  logic [  US_W-1:0] nav_q;
  logic              nav_longer;
  logic              rts_armed_q;
  logic              timer_on_q;
  logic [  US_W-1:0] timer_q;

  // Count microseconds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
    end else begin
      tick_count_q <= tick ? '0 : tick_count_q + 1'b1;
    end
  end

  assign tick = (tick_count_q == TICK_W'(CYC_PER_US - 1));
  assign nav_longer = dag_rsp_nav_valid && !dag_rsp_nav.cf_end && (dag_rsp_nav.duration_us > nav_q);

  // Set, count down and reset the NAV. It counts on a free-running
  // microsecond tick, so a new setting can end up to one microsecond early.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nav_q <= '0;
    end else begin
      if (dag_rsp_nav_valid && dag_rsp_nav.cf_end) begin
        nav_q <= '0;
      end else if (nav_longer) begin
        nav_q <= dag_rsp_nav.duration_us;
      end else if (timer_on_q && tick && (timer_q == US_W'(1))) begin
        nav_q <= '0;
      end else if (tick && (nav_q != '0)) begin
        nav_q <= nav_q - 1'b1;
      end
    end
  end

  // Time the RTS rule from the end of the PPDU that set the NAV
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rts_armed_q <= 1'b0;
      timer_on_q <= 1'b0;
      timer_q <= '0;
    end else begin
      if ((dag_rsp_nav_valid && dag_rsp_nav.cf_end) || phy_mac_rxstart) begin
        rts_armed_q <= 1'b0;
        timer_on_q  <= 1'b0;
      end else if (nav_longer) begin
        rts_armed_q <= dag_rsp_nav.rts;
        timer_on_q  <= 1'b0;
      end else if (dag_rsp_rxend_valid && rts_armed_q) begin
        rts_armed_q <= 1'b0;
        timer_on_q <= 1'b1;
        timer_q <= US_W'(2 * SIFS_US + 2 * SLOT_US) + CTS_US[nav_cts_rate];
      end else if (timer_on_q && tick) begin
        timer_q <= timer_q - 1'b1;
        if (timer_q == US_W'(1)) begin
          timer_on_q <= 1'b0;
        end
      end
    end
  end

  assign nav_busy = (nav_q != '0);

endmodule
