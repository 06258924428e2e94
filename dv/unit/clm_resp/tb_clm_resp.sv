// Response generator unit testbench

module tb_clm_resp;

  import clm_pkg::*;

  localparam int unsigned ROR_LATENCY = 3;
  localparam int unsigned RESPONSE_BOUND = 640;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;

  logic                        clk;
  logic                        rst_n;
  cfg_t                        reg_all_cfg;
  logic                        phy_mac_rxstart;
  logic                        phy_mac_cca_busy;
  logic                        dag_rsp_rxend_valid;
  rx_end_info_t                dag_rsp_rxend;
  logic                        dag_rsp_nav_valid;
  nav_update_t                 dag_rsp_nav;
  logic                        rsp_at_req_valid;
  at_req_t                     rsp_at_req;
  logic                        at_rsp_req_ready;
  logic                        airtime_rsp_ready;
  int                          at_hold_left = 0;
  int                          ror_latency = ROR_LATENCY;
  logic                        at_rsp_rsp_valid;
  at_rsp_t                     at_rsp_rsp;
  logic                        at_rsp_rsp_error;
  logic                        rsp_ror_ba_req_valid;
  logic         [  SESS_W-1:0] rsp_ror_ba_req_session;
  logic                        ror_rsp_ba_valid;
  logic         [    SN_W-1:0] ror_rsp_ba_ssn;
  logic         [        63:0] ror_rsp_ba_bitmap;
  logic                        rsp_agg_ctrl_valid;
  ctrl_frame_t                 rsp_agg_ctrl;
  logic                        agg_rsp_ctrl_ready;
  logic                        rsp_ca_nav_busy;
  logic                        rsp_ca_resp_busy;
  logic         [RSP_EV_W-1:0] rsp_reg_event;

  logic                        at_ca_req_ready;
  logic                        at_ca_rsp_valid;
  at_rsp_t                     at_ca_rsp;
  logic                        at_ca_rsp_error;
  logic                        at_agg_req_ready;
  logic                        at_agg_rsp_valid;
  at_rsp_t                     at_agg_rsp;
  logic                        at_agg_rsp_error;

  clm_resp dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_all_cfg           (reg_all_cfg),
      .phy_mac_rxstart       (phy_mac_rxstart),
      .dag_rsp_rxend_valid   (dag_rsp_rxend_valid),
      .dag_rsp_rxend         (dag_rsp_rxend),
      .dag_rsp_nav_valid     (dag_rsp_nav_valid),
      .dag_rsp_nav           (dag_rsp_nav),
      .rsp_at_req_valid      (rsp_at_req_valid),
      .rsp_at_req            (rsp_at_req),
      .at_rsp_req_ready      (at_rsp_req_ready),
      .at_rsp_rsp_valid      (at_rsp_rsp_valid),
      .at_rsp_rsp            (at_rsp_rsp),
      .at_rsp_rsp_error      (at_rsp_rsp_error),
      .rsp_ror_ba_req_valid  (rsp_ror_ba_req_valid),
      .rsp_ror_ba_req_session(rsp_ror_ba_req_session),
      .ror_rsp_ba_valid      (ror_rsp_ba_valid),
      .ror_rsp_ba_ssn        (ror_rsp_ba_ssn),
      .ror_rsp_ba_bitmap     (ror_rsp_ba_bitmap),
      .rsp_agg_ctrl_valid    (rsp_agg_ctrl_valid),
      .rsp_agg_ctrl          (rsp_agg_ctrl),
      .agg_rsp_ctrl_ready    (agg_rsp_ctrl_ready),
      .rsp_ca_nav_busy       (rsp_ca_nav_busy),
      .rsp_ca_resp_busy      (rsp_ca_resp_busy),
      .rsp_reg_event         (rsp_reg_event)
  );

  // Compute air times with the real unit, other clients idle
  clm_airtime u_airtime (
      .clk             (clk),
      .rst_n           (rst_n),
      .rsp_at_req_valid(rsp_at_req_valid && (at_hold_left == 0)),
      .rsp_at_req      (rsp_at_req),
      .at_rsp_req_ready(airtime_rsp_ready),
      .at_rsp_rsp_valid(at_rsp_rsp_valid),
      .at_rsp_rsp      (at_rsp_rsp),
      .at_rsp_rsp_error(at_rsp_rsp_error),
      .ca_at_req_valid (1'b0),
      .ca_at_req       ('0),
      .at_ca_req_ready (at_ca_req_ready),
      .at_ca_rsp_valid (at_ca_rsp_valid),
      .at_ca_rsp       (at_ca_rsp),
      .at_ca_rsp_error (at_ca_rsp_error),
      .agg_at_req_valid(1'b0),
      .agg_at_req      ('0),
      .at_agg_req_ready(at_agg_req_ready),
      .at_agg_rsp_valid(at_agg_rsp_valid),
      .at_agg_rsp      (at_agg_rsp),
      .at_agg_rsp_error(at_agg_rsp_error)
  );

  // Hold off the air-time unit when asked
  always @(posedge clk) begin
    if (rsp_at_req_valid && (at_hold_left > 0)) begin
      at_hold_left--;
    end
  end

  assign at_rsp_req_ready = airtime_rsp_ready && (at_hold_left == 0);

  // Reorder scoreboard event, applied in arrival order
  typedef struct packed {
    logic        read;
    logic [5:0]  bit_index;
    logic [31:0] due;
  } ror_event_t;

  string                 out_dir;
  int                    log_fd;
  int                    errors;
  longint                cycle;
  longint                rxend_cycle;
  int                    stall_left;
  logic       [SN_W-1:0] score_ssn;
  logic       [    63:0] score_bitmap;
  ror_event_t            ror_events   [       $];
  int                    events       [RSP_EV_W];
  logic                  nav_busy_q;

  // Run the clock and the watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_clm_resp: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Stop at the first error when run as a mutant check
  bit stop_on_error = $test$plusargs("stop_on_error");
  always @(posedge clk) begin
    if (stop_on_error && errors != 0) $fatal(1, "stopped at the first error");
  end

  // Model the reorder engine pipeline
  always @(posedge clk) begin
    ror_rsp_ba_valid <= 1'b0;
    if (rst_n && rsp_ror_ba_req_valid) begin
      ror_events.push_back({1'b1, 6'd0, 32'(cycle + ror_latency - 1)});
    end
    while (ror_events.size() != 0 && ror_events[0].due <= 32'(cycle)) begin
      if (ror_events[0].read) begin
        ror_rsp_ba_valid <= 1'b1;
        ror_rsp_ba_ssn <= score_ssn;
        ror_rsp_ba_bitmap <= score_bitmap;
      end else begin
        score_bitmap[ror_events[0].bit_index] = 1'b1;
      end
      void'(ror_events.pop_front());
    end
  end

  // Stall the framer when asked, and log every response
  always @(posedge clk) begin
    if (rst_n && log_fd != 0) begin
      if (rsp_agg_ctrl_valid && agg_rsp_ctrl_ready) begin
        $fdisplay(log_fd, "CTRL %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle - rxend_cycle,
                  rsp_agg_ctrl.kind, rsp_agg_ctrl.txvector.rate.mcs, rsp_agg_ctrl.duration_us,
                  rsp_agg_ctrl.ra, rsp_agg_ctrl.ta, rsp_agg_ctrl.tid, rsp_agg_ctrl.ssn,
                  rsp_agg_ctrl.bitmap, rsp_agg_ctrl.txvector.psdu_length,
                  rsp_agg_ctrl.txvector.sifs_start);
        if (rsp_agg_ctrl.txvector.rate.format != FMT_NON_HT) begin
          $display("tb: error, response not in a non-HT PPDU");
          errors++;
        end
      end
      if (rsp_ca_nav_busy != nav_busy_q) begin
        $fdisplay(log_fd, "%s %0d", rsp_ca_nav_busy ? "NAVON" : "NAVOFF", cycle);
      end
      nav_busy_q <= rsp_ca_nav_busy;
      for (int i = 0; i < RSP_EV_W; i++) begin
        if (rsp_reg_event[i]) begin
          events[i]++;
        end
      end
    end
    if (stall_left > 0) begin
      stall_left--;
      agg_rsp_ctrl_ready <= 1'b0;
    end else begin
      agg_rsp_ctrl_ready <= 1'b1;
    end
  end

  // Wait a number of cycles
  task automatic idle(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Pulse one input for a cycle between clock edges
  task automatic play(input string path);
    int fd;
    string cmd;
    int a;
    int b;
    int c;
    int d;
    int e;
    int f;
    int g;
    int h;
    int s;
    int t;
    int u;
    longint unsigned wide;
    int count;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL tb_clm_resp: no stimulus at %s", path);
      $fatal(1);
    end
    count = 0;
    while ($fscanf(
        fd, "%s", cmd
    ) == 1) begin
      @(negedge clk);
      case (cmd)
        "CFG": begin
          void'($fscanf(fd, "%h", wide));
          reg_all_cfg.own_addr = wide[47:0];
        end
        "BASIC": begin
          void'($fscanf(fd, "%d", a));
          reg_all_cfg.basic_rates = 8'(a);
        end
        "SCORE": begin
          void'($fscanf(fd, "%d %d", a, b));
          score_ssn = SN_W'(a);
          score_bitmap = 64'(b);
        end
        "LATE": begin
          void'($fscanf(fd, "%d %d", a, b));
          ror_events.push_back({1'b0, 6'(a), 32'(cycle + ROR_LATENCY)});
          idle(b);
        end
        "RX": begin
          void'($fscanf(
              fd, "%d %d %d %d %d %d %d %d %h %d %d %d", a, b, c, d, e, f, g, h, wide, s, t, u
          ));
          dag_rsp_rxend = '0;
          dag_rsp_rxend.rxvector.rate.format = phy_format_e'(a);
          dag_rsp_rxend.rxvector.rate.mcs = 4'(b);
          dag_rsp_rxend.vht = (a == FMT_VHT);
          dag_rsp_rxend.ack_needed = c[0];
          dag_rsp_rxend.ba_needed = d[0];
          dag_rsp_rxend.rts_to_us = e[0];
          dag_rsp_rxend.bar_to_us = f[0];
          dag_rsp_rxend.error = g[0];
          dag_rsp_rxend.any_good = !g[0];
          dag_rsp_rxend.duration = 16'(h);
          dag_rsp_rxend.ta = wide[47:0];
          dag_rsp_rxend.sess_hit = s[0];
          dag_rsp_rxend.session = SESS_W'(t);
          dag_rsp_rxend.tid = TID_W'(u);
          dag_rsp_rxend_valid = 1'b1;
          rxend_cycle = cycle + 1;
          @(negedge clk);
          dag_rsp_rxend_valid = 1'b0;
          if (count % 16 == 0) begin
            $display("tb: receive end %0d at cycle %0d", count, cycle);
          end
          count++;
        end
        "NAV": begin
          void'($fscanf(fd, "%d %d %d", a, b, c));
          dag_rsp_nav.duration_us = 16'(a);
          dag_rsp_nav.rts = b[0];
          dag_rsp_nav.cf_end = c[0];
          dag_rsp_nav_valid = 1'b1;
          @(negedge clk);
          dag_rsp_nav_valid = 1'b0;
        end
        "RXSTART": begin
          phy_mac_rxstart = 1'b1;
          @(negedge clk);
          phy_mac_rxstart = 1'b0;
        end
        "CCA": begin
          void'($fscanf(fd, "%d", a));
          phy_mac_cca_busy = a[0];
        end
        "ATHOLD": begin
          void'($fscanf(fd, "%d %d", a, b));
          at_hold_left = a;
          ror_latency = b;
        end
        "STALL": begin
          void'($fscanf(fd, "%d", a));
          stall_left = a;
        end
        "RESET": begin
          rst_n = 1'b0;
          ror_events.delete();
          $display("tb: reset at cycle %0d", cycle);
          idle(3);
          if (rsp_agg_ctrl_valid || rsp_at_req_valid || rsp_ca_nav_busy || rsp_ca_resp_busy) begin
            $display("tb: error, output active in reset");
            errors++;
          end
          rst_n = 1'b1;
        end
        "IDLE": begin
          void'($fscanf(fd, "%d", a));
          idle(a);
        end
        "DONE": begin
          $display("tb: stimulus done after %0d receive ends", count);
        end
        default: begin
          $display("tb: error, unknown command %s", cmd);
          errors++;
        end
      endcase
    end
    $fclose(fd);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    rxend_cycle = 0;
    log_fd = 0;
    stall_left = 0;
    nav_busy_q = 1'b0;
    score_ssn = '0;
    score_bitmap = '0;
    for (int i = 0; i < RSP_EV_W; i++) begin
      events[i] = 0;
    end
    if (!$value$plusargs("out=%s", out_dir)) begin
      out_dir = ".";
    end
    // Assert reset as an edge before the first clock, whatever the initial state
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    reg_all_cfg = '0;
    phy_mac_rxstart = 1'b0;
    phy_mac_cca_busy = 1'b0;
    dag_rsp_rxend_valid = 1'b0;
    dag_rsp_rxend = '0;
    dag_rsp_nav_valid = 1'b0;
    dag_rsp_nav = '0;
    agg_rsp_ctrl_ready = 1'b1;
    idle(5);
    rst_n  = 1'b1;
    log_fd = $fopen({out_dir, "/resp_log.txt"}, "w");
    idle(5);
    $display("tb: reset released");
    play({out_dir, "/stimulus.txt"});
    idle(100);
    $fdisplay(log_fd, "EVENTS %0d %0d %0d %0d", events[0], events[1], events[2], events[3]);
    $fclose(log_fd);
    if (errors != 0) begin
      $display("FAIL tb_clm_resp: %0d errors", errors);
      $fatal(1);
    end
    $display("tb: run finished with no bench errors, results go to check.py");
    $finish;
  end

endmodule
