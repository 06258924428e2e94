// Receive-to-response path testbench

module tb_clm_rx_respond;

  import clm_pkg::*;

  localparam int unsigned ROR_LATENCY = 4;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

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
  logic                           dag_stg_rsv_valid;
  logic          [MPDU_LEN_W-1:0] dag_stg_rsv_length;
  logic                           dag_stg_wr_valid;
  logic          [          63:0] dag_stg_wr_data;
  logic                           dag_stg_close_valid;
  rx_stage_hdr_t                  dag_stg_close_hdr;
  rx_stage_info_t                 dag_stg_close_info;
  logic          [MPDU_LEN_W-1:0] dag_stg_ask_length;
  logic                           dag_dma_buf_take;
  logic                           dag_dma_buf_return;
  logic                           dag_ror_req_valid;
  ror_req_t                       dag_ror_req;
  logic                           ror_dag_answer_valid;
  ror_answer_e                    ror_dag_answer;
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
  logic                           rsp_at_req_valid;
  at_req_t                        rsp_at_req;
  logic                           at_rsp_req_ready;
  logic                           at_rsp_rsp_valid;
  at_rsp_t                        at_rsp_rsp;
  logic                           at_rsp_rsp_error;
  logic                           rsp_ror_ba_req_valid;
  logic          [    SESS_W-1:0] rsp_ror_ba_req_session;
  logic                           ror_rsp_ba_valid;
  logic          [      SN_W-1:0] ror_rsp_ba_ssn;
  logic          [          63:0] ror_rsp_ba_bitmap;
  logic                           rsp_agg_ctrl_valid;
  ctrl_frame_t                    rsp_agg_ctrl;
  logic                           rsp_ca_nav_busy;
  logic                           rsp_ca_resp_busy;
  logic          [  RSP_EV_W-1:0] rsp_reg_event;
  logic                           at_ca_req_ready;
  logic                           at_ca_rsp_valid;
  at_rsp_t                        at_ca_rsp;
  logic                           at_ca_rsp_error;
  logic                           at_agg_req_ready;
  logic                           at_agg_rsp_valid;
  at_rsp_t                        at_agg_rsp;
  logic                           at_agg_rsp_error;

  clm_rx_deagg #(
      .SMALL_BUILD(1'b0),
      .ROR_LATENCY(ROR_LATENCY)
  ) u_deagg (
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
      .phy_mac_rxend_error (RXEND_OK),
      .dag_stg_rsv_valid   (dag_stg_rsv_valid),
      .dag_stg_rsv_length  (dag_stg_rsv_length),
      .dag_stg_ask_length  (dag_stg_ask_length),
      .stg_dag_rsv_ok      (1'b1),
      .dag_stg_wr_valid    (dag_stg_wr_valid),
      .dag_stg_wr_data     (dag_stg_wr_data),
      .dag_stg_close_valid (dag_stg_close_valid),
      .dag_stg_close_hdr   (dag_stg_close_hdr),
      .dag_stg_close_info  (dag_stg_close_info),
      .dma_dag_buf_avail   (1'b1),
      .dag_dma_buf_take    (dag_dma_buf_take),
      .dag_dma_buf_return  (dag_dma_buf_return),
      .dag_ror_req_valid   (dag_ror_req_valid),
      .dag_ror_req         (dag_ror_req),
      .ror_dag_answer_valid(ror_dag_answer_valid),
      .ror_dag_answer      (ror_dag_answer),
      .ror_dag_answer_gen  ('0),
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

  clm_resp u_resp (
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
      .agg_rsp_ctrl_ready    (1'b1),
      .rsp_ca_nav_busy       (rsp_ca_nav_busy),
      .rsp_ca_resp_busy      (rsp_ca_resp_busy),
      .rsp_reg_event         (rsp_reg_event)
  );

  clm_airtime u_airtime (
      .clk             (clk),
      .rst_n           (rst_n),
      .rsp_at_req_valid(rsp_at_req_valid),
      .rsp_at_req      (rsp_at_req),
      .at_rsp_req_ready(at_rsp_req_ready),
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

  // Reorder pipeline event: a commit, or a block-ack read
  typedef struct packed {
    logic            read;
    logic [SN_W-1:0] sn;
    logic [31:0]     due;
  } ror_event_t;

  string                 out_dir;
  int                    log_fd;
  int                    errors;
  longint                cycle;
  longint                rxend_cycle;
  logic       [SN_W-1:0] session_ssn;
  logic       [    63:0] session_bitmap;
  ror_event_t            ror_events     [$];
  int                    answer_due     [$];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_clm_rx_respond: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Model the reorder engine: requests in arrival order, receiver first
  always @(posedge clk) begin
    ror_dag_answer_valid <= 1'b0;
    ror_rsp_ba_valid <= 1'b0;
    if (rst_n && dag_ror_req_valid) begin
      answer_due.push_back(int'(cycle) + ROR_LATENCY - 1);
      if (dag_ror_req.kind == ROR_REQ_COMMIT) begin
        ror_events.push_back({1'b0, dag_ror_req.sn, 32'(cycle + ROR_LATENCY - 1)});
      end
    end
    if (rst_n && rsp_ror_ba_req_valid) begin
      ror_events.push_back({1'b1, SN_W'(0), 32'(cycle + ROR_LATENCY - 1)});
    end
    if (answer_due.size() != 0 && answer_due[0] == int'(cycle)) begin
      void'(answer_due.pop_front());
      ror_dag_answer_valid <= 1'b1;
      ror_dag_answer <= ROR_STORE;
    end
    while (ror_events.size() != 0 && ror_events[0].due <= 32'(cycle)) begin
      if (ror_events[0].read) begin
        ror_rsp_ba_valid <= 1'b1;
        ror_rsp_ba_ssn <= session_ssn;
        ror_rsp_ba_bitmap <= session_bitmap;
      end else begin
        session_bitmap[6'(ror_events[0].sn-session_ssn)] = 1'b1;
      end
      void'(ror_events.pop_front());
    end
  end

  // Log responses with their distance from the PHY receive end
  always @(posedge clk) begin
    if (rst_n && log_fd != 0) begin
      if (phy_mac_rxend) begin
        rxend_cycle = cycle;
      end
      if (rsp_agg_ctrl_valid) begin
        $fdisplay(log_fd, "CTRL %0d %0d %0d %0d %0d %0d %0d", cycle - rxend_cycle,
                  rsp_agg_ctrl.kind, rsp_agg_ctrl.txvector.rate.mcs, rsp_agg_ctrl.duration_us,
                  rsp_agg_ctrl.ra, rsp_agg_ctrl.ssn, rsp_agg_ctrl.bitmap);
      end
    end
  end

  // Write one table entry between clock edges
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

  // Play the stimulus file, one PHY action per cycle
  task automatic play(input string path);
    int fd;
    string cmd;
    int a;
    int b;
    int c;
    int d;
    longint unsigned wide;
    logic [63:0] beat;
    sta_entry_t station;
    rx_sess_entry_t session;
    int count;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL tb_clm_rx_respond: no stimulus at %s", path);
      $fatal(1);
    end
    count = 0;
    while ($fscanf(
        fd, "%s", cmd
    ) == 1) begin
      case (cmd)
        "CFG": begin
          void'($fscanf(fd, "%h %d", wide, a));
          @(negedge clk);
          reg_all_cfg.own_addr = wide[47:0];
          reg_all_cfg.basic_rates = 8'(a);
        end
        "STA": begin
          void'($fscanf(fd, "%d %h", a, wide));
          station = '0;
          station.valid = 1'b1;
          station.addr = wide[47:0];
          station.max_mpdu = MAX_MPDU_11454;
          table_write(TBL_STATION, a, TBL_DATA_W'(station));
        end
        "SESS": begin
          void'($fscanf(fd, "%d %d %d %d", a, b, c, d));
          session = '0;
          session.valid = 1'b1;
          session.station = STA_W'(b);
          session.tid = TID_W'(c);
          session.ssn = SN_W'(d);
          session_ssn = SN_W'(d);
          session_bitmap = '0;
          table_write(TBL_RX_SESS, a, TBL_DATA_W'(session));
        end
        "PPDU": begin
          void'($fscanf(fd, "%d %d %d", a, b, c));
          @(negedge clk);
          phy_mac_rxvector = '0;
          phy_mac_rxvector.rate.format = phy_format_e'(a);
          phy_mac_rxvector.rate.mcs = 4'(b);
          phy_mac_rxvector.psdu_length = PSDU_LEN_W'(c);
          phy_mac_rxstart = 1'b1;
          @(negedge clk);
          phy_mac_rxstart = 1'b0;
          $display("tb: PPDU %0d at cycle %0d", count, cycle);
          count++;
        end
        "BEAT": begin
          void'($fscanf(fd, "%h", beat));
          @(negedge clk);
          phy_mac_rx_valid = 1'b1;
          phy_mac_rx_data  = beat;
        end
        "END": begin
          @(negedge clk);
          phy_mac_rx_valid = 1'b0;
          phy_mac_rxend = 1'b1;
          @(negedge clk);
          phy_mac_rxend = 1'b0;
          repeat (800) @(negedge clk);
        end
        "DONE": begin
          $display("tb: stimulus done after %0d PPDUs", count);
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
    session_ssn = '0;
    session_bitmap = '0;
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
    phy_mac_rxstart = 1'b0;
    phy_mac_rxvector = '0;
    phy_mac_rx_valid = 1'b0;
    phy_mac_rx_data = '0;
    phy_mac_rxend = 1'b0;
    repeat (5) @(negedge clk);
    rst_n  = 1'b1;
    log_fd = $fopen({out_dir, "/respond_log.txt"}, "w");
    repeat (5) @(negedge clk);
    $display("tb: reset released");
    play({out_dir, "/stimulus.txt"});
    $fclose(log_fd);
    if (errors != 0) begin
      $display("FAIL tb_clm_rx_respond: %0d errors", errors);
      $fatal(1);
    end
    $display("tb: run finished with no bench errors, results go to check.py");
    $finish;
  end

endmodule
