// Receive deaggregator unit testbench

module tb_clm_rx_deagg #(
    parameter bit SMALL_BUILD = 1'b0
);

  import clm_pkg::*;

  localparam int unsigned ROR_LATENCY = 4;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic                           clk;
  logic                           rst_n;
  cfg_t                           reg_all_cfg;
  logic                           reg_dag_tbl_wr_valid;
  tbl_wr_t                        reg_dag_tbl_wr;
  logic                           dag_reg_tbl_wr_ready;
  logic                           phy_mac_rxstart;
  rxvector_t                      phy_mac_rxvector;
  logic                           phy_mac_rx_valid;
  logic          [          63:0] phy_mac_rx_data;
  logic                           mac_phy_rx_ready;
  logic                           phy_mac_rxend;
  rxend_error_e                   phy_mac_rxend_error;
  logic                           dag_stg_rsv_valid;
  logic          [MPDU_LEN_W-1:0] dag_stg_rsv_length;
  logic                           stg_dag_rsv_ok;
  logic                           dag_stg_wr_valid;
  logic          [          63:0] dag_stg_wr_data;
  logic                           dag_stg_close_valid;
  rx_stage_hdr_t                  dag_stg_close_hdr;
  rx_stage_info_t                 dag_stg_close_info;
  logic          [MPDU_LEN_W-1:0] dag_stg_ask_length;
  logic                           dma_dag_buf_avail;
  logic                           dag_dma_buf_take;
  logic                           dag_dma_buf_return;
  logic                           dag_ror_req_valid;
  ror_req_t                       dag_ror_req;
  logic                           ror_dag_answer_valid;
  ror_answer_e                    ror_dag_answer;
  logic          [SESS_GEN_W-1:0] ror_dag_answer_gen;
  logic                           dag_rsp_rxend_valid;
  rx_end_info_t                   dag_rsp_rxend;
  logic                           dag_rsp_nav_valid;
  nav_update_t                    dag_rsp_nav;
  logic                           dag_ca_rx_busy;
  logic                           dag_ca_rxend_valid;
  logic                           dag_ca_rxend_error;
  logic                           dag_ca_ctrl_valid;
  rx_ctrl_t                       dag_ca_ctrl;
  logic          [  DAG_EV_W-1:0] dag_reg_event;
  dag_event_t                     dag_reg_rx_event;

  clm_rx_deagg #(
      .SMALL_BUILD(SMALL_BUILD),
      .ROR_LATENCY(ROR_LATENCY)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_all_cfg         (reg_all_cfg),
      .ca_dag_tsf_low      ('0),
      .reg_dag_tbl_wr_valid(reg_dag_tbl_wr_valid),
      .reg_dag_tbl_wr      (reg_dag_tbl_wr),
      .dag_reg_tbl_wr_ready(dag_reg_tbl_wr_ready),
      .phy_mac_rxstart     (phy_mac_rxstart),
      .phy_mac_rxvector    (phy_mac_rxvector),
      .phy_mac_rx_valid    (phy_mac_rx_valid),
      .phy_mac_rx_data     (phy_mac_rx_data),
      .mac_phy_rx_ready    (mac_phy_rx_ready),
      .phy_mac_rxend       (phy_mac_rxend),
      .phy_mac_rxend_error (phy_mac_rxend_error),
      .dag_stg_rsv_valid   (dag_stg_rsv_valid),
      .dag_stg_rsv_length  (dag_stg_rsv_length),
      .dag_stg_ask_length  (dag_stg_ask_length),
      .stg_dag_rsv_ok      (stg_dag_rsv_ok),
      .dag_stg_wr_valid    (dag_stg_wr_valid),
      .dag_stg_wr_data     (dag_stg_wr_data),
      .dag_stg_close_valid (dag_stg_close_valid),
      .dag_stg_close_hdr   (dag_stg_close_hdr),
      .dag_stg_close_info  (dag_stg_close_info),
      .dma_dag_buf_avail   (dma_dag_buf_avail),
      .dag_dma_buf_take    (dag_dma_buf_take),
      .dag_dma_buf_return  (dag_dma_buf_return),
      .dag_ror_req_valid   (dag_ror_req_valid),
      .dag_ror_req         (dag_ror_req),
      .ror_dag_answer_valid(ror_dag_answer_valid),
      .ror_dag_answer      (ror_dag_answer),
      .ror_dag_answer_gen  (ror_dag_answer_gen),
      .dag_rsp_rxend_valid (dag_rsp_rxend_valid),
      .dag_rsp_rxend       (dag_rsp_rxend),
      .dag_rsp_nav_valid   (dag_rsp_nav_valid),
      .dag_rsp_nav         (dag_rsp_nav),
      .dag_ca_rx_busy      (dag_ca_rx_busy),
      .dag_ca_rxend_valid  (dag_ca_rxend_valid),
      .dag_ca_rxend_error  (dag_ca_rxend_error),
      .dag_ca_ctrl_valid   (dag_ca_ctrl_valid),
      .dag_ca_ctrl         (dag_ca_ctrl),
      .dag_reg_event       (dag_reg_event),
      .dag_reg_rx_event    (dag_reg_rx_event)
  );

  string       out_dir;
  int          log_fd;
  int          errors;
  longint      cycle;
  int          answers     [       $];
  int          answer_due  [       $];
  ror_answer_e answer_value[       $];
  int          answer_gen  [       $];
  int          events      [DAG_EV_W];

  // One PHY action per cycle, or a receive enable change in line with them
  typedef enum logic [2:0] {
    PHY_IDLE,
    PHY_START,
    PHY_BEAT,
    PHY_END,
    PHY_RX_ENABLE
  } phy_action_e;

  typedef struct packed {
    phy_action_e action;
    logic [63:0] data;
  } phy_step_t;

  phy_step_t phy_steps[$];

  // Run the clock and the watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_clm_rx_deagg: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Stop at the first error when run as a mutant check
  bit stop_on_error = $test$plusargs("stop_on_error");
  always @(posedge clk) begin
    if (stop_on_error && errors != 0) $fatal(1, "stopped at the first error");
  end

  // Drive the PHY from the step queue
  always @(posedge clk) begin
    phy_step_t step;
    phy_mac_rxstart <= 1'b0;
    phy_mac_rx_valid <= 1'b0;
    phy_mac_rxend <= 1'b0;
    if (rst_n && phy_steps.size() != 0) begin
      step = phy_steps.pop_front();
      case (step.action)
        PHY_START: begin
          phy_mac_rxvector <= '0;
          phy_mac_rxvector.rate.format <= phy_format_e'(step.data[1:0]);
          phy_mac_rxvector.psdu_length <= PSDU_LEN_W'(step.data[63:32]);
          phy_mac_rxvector.rssi <= -8'sd40;
          phy_mac_rxstart <= 1'b1;
          if (log_fd != 0) begin
            $fdisplay(log_fd, "MARK %0d", cycle);
          end
        end
        PHY_BEAT: begin
          phy_mac_rx_valid <= 1'b1;
          phy_mac_rx_data  <= step.data;
        end
        PHY_END: begin
          phy_mac_rxend <= 1'b1;
          phy_mac_rxend_error <= rxend_error_e'(step.data[2:0]);
        end
        PHY_RX_ENABLE: begin
          reg_all_cfg.rx_enable <= step.data[0];
          if (log_fd != 0) begin
            $fdisplay(log_fd, "RXEN %0d %0d", cycle, step.data[0]);
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Wait for the PHY steps to play out
  task automatic drain_phy();
    while (phy_steps.size() != 0) begin
      @(posedge clk);
    end
  endtask

  // Answer reorder requests after the fixed latency
  always @(posedge clk) begin
    ror_dag_answer_valid <= 1'b0;
    if (rst_n && dag_ror_req_valid) begin
      answer_due.push_back(int'(cycle) + ROR_LATENCY - 1);
      if (dag_ror_req.kind == ROR_REQ_COMMIT) begin
        if (answers.size() == 0) begin
          $display("tb: error, commit with no answer left");
          errors++;
          answer_value.push_back(ROR_STORE);
          answer_gen.push_back(0);
        end else begin
          // Each answer line holds the answer code plus four times the setup count
          answer_value.push_back(ror_answer_e'(answers[0] % 4));
          answer_gen.push_back(answers.pop_front() / 4);
        end
      end else begin
        answer_value.push_back(ROR_STORE);
        answer_gen.push_back(0);
      end
    end
    if (answer_due.size() != 0 && answer_due[0] == int'(cycle)) begin
      void'(answer_due.pop_front());
      ror_dag_answer_valid <= 1'b1;
      ror_dag_answer <= answer_value.pop_front();
      ror_dag_answer_gen <= SESS_GEN_W'(answer_gen.pop_front());
    end
  end

  // Log every output transfer
  always @(posedge clk) begin
    if (rst_n && log_fd != 0) begin
      if (dag_stg_rsv_valid) begin
        $fdisplay(log_fd, "RSV %0d %0d", cycle, dag_stg_rsv_length);
      end
      if (dag_stg_rsv_valid != dag_dma_buf_take) begin
        $display("tb: error, reservation without its buffer take at %0d", cycle);
        errors++;
      end
      if (dag_dma_buf_return) begin
        $fdisplay(log_fd, "RET %0d", cycle);
      end
      if (dag_ror_req_valid) begin
        $fdisplay(log_fd, "REQ %0d %0d %0d %0d", cycle, dag_ror_req.kind, dag_ror_req.session,
                  dag_ror_req.sn);
      end
      if (dag_stg_wr_valid) begin
        $fdisplay(log_fd, "WR %0d %016h", cycle, dag_stg_wr_data);
      end
      if (dag_stg_close_valid) begin
        $fdisplay(log_fd, "CLOSE %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
                  dag_stg_close_hdr.skip, dag_stg_close_hdr.length, dag_stg_close_hdr.in_session,
                  dag_stg_close_hdr.session, dag_stg_close_hdr.station, dag_stg_close_hdr.tid,
                  dag_stg_close_hdr.sn, dag_stg_close_hdr.session_gen);
      end
      if (dag_ca_ctrl_valid) begin
        $fdisplay(log_fd, "CTRL %0d %0d %0d %0d %0d %0d", cycle, dag_ca_ctrl.frame, dag_ca_ctrl.ta,
                  dag_ca_ctrl.tid, dag_ca_ctrl.ssn, dag_ca_ctrl.bitmap);
      end
      if (dag_rsp_nav_valid) begin
        $fdisplay(log_fd, "NAV %0d %0d %0d %0d", cycle, dag_rsp_nav.duration_us, dag_rsp_nav.rts,
                  dag_rsp_nav.cf_end);
      end
      if (dag_rsp_rxend_valid) begin
        $fdisplay(log_fd, "RXEND %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
                  dag_rsp_rxend.vht, dag_rsp_rxend.any_good, dag_rsp_rxend.ack_needed,
                  dag_rsp_rxend.ba_needed, dag_rsp_rxend.rts_to_us, dag_rsp_rxend.bar_to_us,
                  dag_rsp_rxend.duration, dag_rsp_rxend.ta, dag_rsp_rxend.sess_hit,
                  dag_rsp_rxend.session, dag_rsp_rxend.tid, dag_rsp_rxend.bar_ssn,
                  dag_rsp_rxend.error);
        if (!dag_ca_rxend_valid || (dag_ca_rxend_error != dag_rsp_rxend.error) ||
            !dag_ca_rx_busy) begin
          $display("tb: error, channel-access receive end disagrees at %0d", cycle);
          errors++;
        end
      end
      if (dag_reg_rx_event.mpdu_valid) begin
        $fdisplay(log_fd, "STA %0d %0d %0d", cycle, dag_reg_rx_event.station,
                  dag_reg_rx_event.octets);
      end
      if ({dag_reg_rx_event.other_bss, dag_reg_rx_event.phy_error, dag_reg_rx_event.stored,
           dag_reg_rx_event.refused, dag_reg_rx_event.duplicate, dag_reg_rx_event.no_space,
           dag_reg_rx_event.cut, dag_reg_rx_event.bad_fcs, dag_reg_rx_event.bad_delim} !=
          dag_reg_event) begin
        $display("tb: error, event struct and event bits disagree at %0d", cycle);
        errors++;
      end
      for (int i = 0; i < DAG_EV_W; i++) begin
        if (dag_reg_event[i]) begin
          $fdisplay(log_fd, "EV %0d %0d", cycle, i);
        end
      end
    end
  end

  // Wait a number of cycles
  task automatic idle(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Write one table entry through the handshake, driven between clock edges
  task automatic table_write(input table_e id, input int index, input logic [TBL_DATA_W-1:0] data);
    logic ready_seen;
    @(negedge clk);
    reg_dag_tbl_wr_valid = 1'b1;
    reg_dag_tbl_wr.table_id = id;
    reg_dag_tbl_wr.index = TBL_INDEX_W'(index);
    reg_dag_tbl_wr.data = data;
    do begin
      ready_seen = dag_reg_tbl_wr_ready;
      @(negedge clk);
    end while (!ready_seen);
    reg_dag_tbl_wr_valid = 1'b0;
  endtask

  // Play the stimulus file
  task automatic play(input string path);
    int fd;
    string cmd;
    int a;
    int b;
    int c;
    int d;
    longint unsigned wide;
    longint unsigned bssid;
    logic [63:0] beat;
    sta_entry_t station;
    rx_sess_entry_t session;
    int ppdus;
    string note;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL tb_clm_rx_deagg: no stimulus at %s", path);
      $fatal(1);
    end
    ppdus = 0;
    while ($fscanf(
        fd, "%s", cmd
    ) == 1) begin
      case (cmd)
        "ANS": begin
          void'($fscanf(fd, "%d", a));
          answers.push_back(a);
        end
        "CFG": begin
          void'($fscanf(fd, "%h %d %h", wide, a, bssid));
          @(negedge clk);
          reg_all_cfg.own_addr = wide[47:0];
          reg_all_cfg.accept_group = a[0];
          reg_all_cfg.bssid = bssid[47:0];
          idle(2);
        end
        "STA": begin
          void'($fscanf(fd, "%d %d %h %d", a, b, wide, c));
          station = '0;
          station.valid = b[0];
          station.addr = wide[47:0];
          station.max_mpdu = max_mpdu_e'(c);
          table_write(TBL_STATION, a, TBL_DATA_W'(station));
        end
        "SESS": begin
          void'($fscanf(fd, "%d %d %d %d", a, b, c, d));
          session = '0;
          session.valid = b[0];
          session.station = STA_W'(c);
          session.tid = TID_W'(d);
          table_write(TBL_RX_SESS, a, TBL_DATA_W'(session));
        end
        "RXEN": begin
          void'($fscanf(fd, "%d", a));
          phy_steps.push_back({PHY_RX_ENABLE, 64'(a)});
        end
        "SPACE": begin
          void'($fscanf(fd, "%d %d", a, b));
          @(negedge clk);
          stg_dag_rsv_ok = a[0];
          dma_dag_buf_avail = b[0];
        end
        "NOTE": begin
          void'($fscanf(fd, "%s", note));
          if (ppdus % 8 == 0) begin
            $display("tb: PPDU %0d (%s) at cycle %0d", ppdus, note, cycle);
          end
          ppdus++;
        end
        "RXSTART": begin
          void'($fscanf(fd, "%d %d", a, b));
          phy_steps.push_back({PHY_START, 32'(b), 32'(a)});
          for (int i = 0; i < 3; i++) begin
            phy_steps.push_back({PHY_IDLE, 64'h0});
          end
        end
        "BEAT": begin
          void'($fscanf(fd, "%h", beat));
          phy_steps.push_back({PHY_BEAT, beat});
        end
        "GAP": begin
          void'($fscanf(fd, "%d", a));
          for (int i = 0; i < a; i++) begin
            phy_steps.push_back({PHY_IDLE, 64'h0});
          end
        end
        "RXEND": begin
          void'($fscanf(fd, "%d", a));
          phy_steps.push_back({PHY_END, 64'(a)});
        end
        "RESET": begin
          drain_phy();
          @(negedge clk);
          rst_n = 1'b0;
          $fdisplay(log_fd, "RESET %0d", cycle);
          $display("tb: reset in mid-PPDU at cycle %0d", cycle);
          answer_due.delete();
          answer_value.delete();
          answer_gen.delete();
          idle(3);
          if (mac_phy_rx_ready !== 1'b0 || dag_reg_tbl_wr_ready !== 1'b0) begin
            $display("tb: error, a port is ready in reset");
            errors++;
          end
          @(negedge clk);
          rst_n = 1'b1;
        end
        "IDLE": begin
          void'($fscanf(fd, "%d", a));
          for (int i = 0; i < a; i++) begin
            phy_steps.push_back({PHY_IDLE, 64'h0});
          end
          drain_phy();
        end
        "DONE": begin
          $display("tb: stimulus done after %0d PPDUs", ppdus);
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
    cycle  = 0;
    log_fd = 0;
    if (!$value$plusargs("out=%s", out_dir)) begin
      out_dir = ".";
    end
    // Assert reset as an edge before the first clock, whatever the initial state
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    reg_all_cfg = '0;
    reg_all_cfg.rx_enable = 1'b1;
    reg_dag_tbl_wr_valid = 1'b0;
    reg_dag_tbl_wr = '0;
    stg_dag_rsv_ok = 1'b1;
    dma_dag_buf_avail = 1'b1;
    ror_dag_answer_valid = 1'b0;
    ror_dag_answer = ROR_STORE;
    ror_dag_answer_gen = '0;
    idle(5);
    if (mac_phy_rx_ready !== 1'b0) begin
      $display("tb: error, receive ready high in reset");
      errors++;
    end
    rst_n <= 1'b1;
    log_fd = $fopen({out_dir, "/dag_log.txt"}, "w");
    idle(2);
    if (mac_phy_rx_ready !== 1'b1) begin
      $display("tb: error, receive ready low after reset");
      errors++;
    end
    $display("tb: reset released");
    play({out_dir, "/stimulus.txt"});
    idle(100);
    if (answers.size() != 0) begin
      $display("tb: error, %0d commit answers unused", answers.size());
      errors++;
    end
    $fclose(log_fd);
    if (errors != 0) begin
      $display("FAIL tb_clm_rx_deagg: %0d errors", errors);
      $fatal(1);
    end
    $display("tb: run finished with no bench errors, results go to check.py");
    $finish;
  end

endmodule
