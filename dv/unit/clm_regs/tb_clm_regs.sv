// Register block unit test

module tb_clm_regs
  import clm_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
);

  localparam int unsigned WATCHDOG = 400000;
  localparam string BUILD_NAME = SMALL_BUILD ? "small" : "large";
  localparam int unsigned STATIONS = build_stations(SMALL_BUILD);
  localparam int unsigned SESSIONS = build_sessions(SMALL_BUILD);
  localparam int unsigned UNITS = 5;
  localparam int unsigned UNIT_AGG = 0;
  localparam int unsigned UNIT_DAG = 1;
  localparam int unsigned UNIT_TBA = 2;
  localparam int unsigned UNIT_ROR = 3;
  localparam int unsigned UNIT_DMA = 4;
  localparam logic [15:0] ADDR_TBL_TABLE = 16'h0300;
  localparam logic [15:0] ADDR_TBL_INDEX = 16'h0304;
  localparam logic [15:0] ADDR_TBL_CMD = 16'h0308;
  localparam logic [15:0] ADDR_TBL_STATUS = 16'h030C;
  localparam logic [15:0] ADDR_TBL_DATA0 = 16'h0310;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0400;
  localparam logic [15:0] ADDR_IRQ_MASK = 16'h0404;
  localparam logic [15:0] ADDR_IRQ_RAW = 16'h0408;
  localparam logic [15:0] ADDR_IRQ_ERR_RING = 16'h040C;
  localparam logic [15:0] ADDR_IRQ_COAL_TX = 16'h0410;
  localparam logic [15:0] ADDR_IRQ_COAL_RX = 16'h0414;
  localparam logic [15:0] ADDR_CNT_BAD_FCS = 16'h0500;
  localparam logic [15:0] ADDR_CNT_ACK_SENT = 16'h051C;
  localparam logic [15:0] ADDR_ECC_SCRUB = 16'h0150;
  localparam logic [15:0] ADDR_ECC_INJECT = 16'h0154;
  localparam logic [15:0] ADDR_ECC_LOG = 16'h0418;
  localparam logic [15:0] ADDR_ECC_LOG_SYNDROME = 16'h041C;
  localparam logic [15:0] ADDR_ECC_COUNTS = 16'h0540;
  localparam logic [15:0] ADDR_ECC_LOST = 16'h0544;
  localparam logic [15:0] ADDR_TSF_LO = 16'h0200;
  localparam logic [15:0] ADDR_TSF_HI = 16'h0204;
  localparam logic [15:0] ADDR_RING_BASE = 16'h1000;
  localparam logic [15:0] ADDR_CNT_ECC_UNCORR = 16'h0548;
  localparam logic [15:0] ADDR_CNT_AC_BASE = 16'h0600;
  localparam logic [15:0] ADDR_CNT_STA_BASE = 16'h2000;
  localparam int unsigned STA_COUNTERS = 7;
  localparam int unsigned FLAT_COUNTERS = 24;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_clm_regs watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Stop at the first error when run as a mutant check
  bit stop_on_error = $test$plusargs("stop_on_error");
  always @(posedge clk) begin
    if (stop_on_error && errors != 0) $fatal(1, "stopped at the first error");
  end

  // -------------------------------------------------------------------
  // Design under test
  // -------------------------------------------------------------------

  logic                              aw_valid = 1'b0;
  axil_ax_t                          aw = '0;
  logic                              aw_ready;
  logic                              w_valid = 1'b0;
  axil_w_t                           w = '0;
  logic                              w_ready;
  logic                              b_valid;
  axi_resp_e                         b_resp;
  logic                              b_ready = 1'b1;
  logic                              ar_valid = 1'b0;
  axil_ax_t                          ar = '0;
  logic                              ar_ready;
  logic                              r_valid;
  axil_r_t                           r;
  logic                              r_ready = 1'b1;
  cfg_t                              cfg;
  logic           [       UNITS-1:0] wr_valid;
  tbl_wr_t                           wr                            [UNITS];
  logic                              key_wr_valid;
  tbl_wr_t                           key_wr;
  int unsigned                       key_writes = 0;
  logic           [       UNITS-1:0] wr_ready = '0;
  logic           [             3:0] rd_valid;
  logic                              key_rd_valid;
  logic           [ TBL_INDEX_W-1:0] key_rd_index;
  logic                              key_rsp_valid = 1'b0;
  logic           [  TBL_DATA_W-1:0] key_rsp_data = '0;
  int unsigned                       key_reads = 0;
  logic           [ TBL_INDEX_W-1:0] rd_index                      [    4];
  logic           [             3:0] rd_ready = '0;
  logic           [             3:0] rd_data_valid = '0;
  logic           [  TBL_DATA_W-1:0] rd_data                       [    4];
  logic                              tsf_wr_valid;
  logic           [            63:0] tsf_wr;
  logic           [            63:0] tsf = 64'h0000_0001_FFFF_FF00;
  logic                              doorbell_valid;
  logic           [      RING_W-1:0] doorbell_ring;
  logic           [RING_INDEX_W-1:0] doorbell_index;
  logic           [    DMA_EV_W-1:0] dma_event = '0;
  logic           [      RING_W-1:0] err_ring = '0;
  logic           [    DAG_EV_W-1:0] dag_event = '0;
  logic           [TBA_REG_EV_W-1:0] tba_event = '0;
  logic           [CRY_REG_EV_W-1:0] cry_event = '0;
  logic           [STG_REG_EV_W-1:0] stg_event = '0;
  logic           [    RSP_EV_W-1:0] rsp_event = '0;
  logic                              cnt_tx_valid = 1'b0;
  cnt_tx_event_t                     cnt_tx = '0;
  logic                              cnt_rx_valid = 1'b0;
  cnt_rx_event_t                     cnt_rx = '0;
  logic                              cnt_rx_ready;
  cnt_ac_event_t                     cnt_ac = '0;
  cnt_err_event_t                    cnt_err = '0;
  logic           [            15:0] scrub_interval;
  logic                              inject_valid;
  logic                              inject_rx;
  logic                              inject_double;
  logic                              log_valid;
  logic                              log_ready;
  stg_err_log_t                      log_record;
  logic           [            15:0] corrected_count = '0;
  logic           [            15:0] uncorrectable_count = '0;
  logic           [            15:0] lost_count = '0;
  logic                              irq;
  sess_hold_t                        sess_hold;

  clm_regs #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .host_reg_aw_valid(aw_valid),
      .host_reg_aw(aw),
      .reg_host_aw_ready(aw_ready),
      .host_reg_w_valid(w_valid),
      .host_reg_w(w),
      .reg_host_w_ready(w_ready),
      .reg_host_b_valid(b_valid),
      .reg_host_b_resp(b_resp),
      .host_reg_b_ready(b_ready),
      .host_reg_ar_valid(ar_valid),
      .host_reg_ar(ar),
      .reg_host_ar_ready(ar_ready),
      .reg_host_r_valid(r_valid),
      .reg_host_r(r),
      .host_reg_r_ready(r_ready),
      .reg_all_cfg(cfg),
      .reg_agg_tbl_wr_valid(wr_valid[UNIT_AGG]),
      .reg_agg_tbl_wr(wr[UNIT_AGG]),
      .agg_reg_tbl_wr_ready(wr_ready[UNIT_AGG]),
      .reg_dag_tbl_wr_valid(wr_valid[UNIT_DAG]),
      .reg_dag_tbl_wr(wr[UNIT_DAG]),
      .dag_reg_tbl_wr_ready(wr_ready[UNIT_DAG]),
      .reg_tba_tbl_wr_valid(wr_valid[UNIT_TBA]),
      .reg_tba_tbl_wr(wr[UNIT_TBA]),
      .tba_reg_tbl_wr_ready(wr_ready[UNIT_TBA]),
      .reg_ror_tbl_wr_valid(wr_valid[UNIT_ROR]),
      .reg_ror_tbl_wr(wr[UNIT_ROR]),
      .ror_reg_tbl_wr_ready(wr_ready[UNIT_ROR]),
      .reg_dma_tbl_wr_valid(wr_valid[UNIT_DMA]),
      .reg_dma_tbl_wr(wr[UNIT_DMA]),
      .dma_reg_tbl_wr_ready(wr_ready[UNIT_DMA]),
      .reg_cry_tbl_wr_valid(key_wr_valid),
      .reg_cry_tbl_wr(key_wr),
      .cry_reg_tbl_wr_ready(1'b1),
      .reg_agg_sess_hold(sess_hold),
      .reg_agg_tbl_rd_valid(rd_valid[0]),
      .reg_agg_tbl_rd_index(rd_index[0]),
      .agg_reg_tbl_rd_ready(rd_ready[0]),
      .agg_reg_tbl_rd_valid(rd_data_valid[0]),
      .agg_reg_tbl_rd_data(rd_data[0]),
      .reg_tba_tbl_rd_valid(rd_valid[1]),
      .reg_tba_tbl_rd_index(rd_index[1]),
      .tba_reg_tbl_rd_ready(rd_ready[1]),
      .tba_reg_tbl_rd_valid(rd_data_valid[1]),
      .tba_reg_tbl_rd_data(rd_data[1]),
      .reg_ror_tbl_rd_valid(rd_valid[2]),
      .reg_ror_tbl_rd_index(rd_index[2]),
      .ror_reg_tbl_rd_ready(rd_ready[2]),
      .ror_reg_tbl_rd_valid(rd_data_valid[2]),
      .ror_reg_tbl_rd_data(rd_data[2]),
      .reg_dma_tbl_rd_valid(rd_valid[3]),
      .reg_dma_tbl_rd_index(rd_index[3]),
      .dma_reg_tbl_rd_ready(rd_ready[3]),
      .dma_reg_tbl_rd_valid(rd_data_valid[3]),
      .dma_reg_tbl_rd_data(rd_data[3]),
      .reg_cry_tbl_rd_valid(key_rd_valid),
      .reg_cry_tbl_rd_index(key_rd_index),
      .cry_reg_tbl_rd_ready(1'b1),
      .cry_reg_tbl_rd_valid(key_rsp_valid),
      .cry_reg_tbl_rd_data(key_rsp_data),
      .reg_ca_tsf_wr_valid(tsf_wr_valid),
      .reg_ca_tsf_wr(tsf_wr),
      .ca_all_tsf(tsf),
      .reg_dma_doorbell_valid(doorbell_valid),
      .reg_dma_doorbell_ring(doorbell_ring),
      .reg_dma_doorbell_index(doorbell_index),
      .dma_reg_event(dma_event),
      .dma_reg_err_ring(err_ring),
      .dag_reg_event(dag_event),
      .tba_reg_event(tba_event),
      .cry_reg_event(cry_event),
      .stg_reg_event(stg_event),
      .rsp_reg_event(rsp_event),
      .tba_reg_cnt_tx_valid(cnt_tx_valid),
      .tba_reg_cnt_tx(cnt_tx),
      .dma_reg_cnt_rx_valid(cnt_rx_valid && cnt_rx_ready),
      .dma_reg_cnt_rx(cnt_rx),
      .reg_dma_cnt_rx_ready(cnt_rx_ready),
      .ca_reg_cnt_ac(cnt_ac),
      .top_reg_cnt_err(cnt_err),
      .reg_stg_scrub_interval(scrub_interval),
      .reg_stg_inject_valid(inject_valid),
      .reg_stg_inject_rx(inject_rx),
      .reg_stg_inject_double(inject_double),
      .stg_reg_log_valid(log_valid),
      .reg_stg_log_ready(log_ready),
      .stg_reg_log(log_record),
      .stg_reg_corrected_count(corrected_count),
      .stg_reg_uncorrectable_count(uncorrectable_count),
      .stg_reg_lost_count(lost_count),
      .mac_host_irq(irq)
  );

  // -------------------------------------------------------------------
  // Unit models
  // -------------------------------------------------------------------

  // Entries as the owning units hold them, keyed by table and index
  logic        [  TBL_DATA_W-1:0] entries              [UNITS] [int];
  tbl_wr_t                        taken                [UNITS] [$];
  int unsigned                    unit_ready_pct = 100;
  bit                             units_stalled = 1'b0;
  int unsigned                    read_delay           [    4];
  logic        [RING_INDEX_W-1:0] doorbells            [int];
  int unsigned                    doorbell_count = 0;
  int unsigned                    tsf_writes = 0;
  logic        [            63:0] tsf_written;

  // Take table writes with random backpressure
  always @(negedge clk) begin
    for (int u = 0; u < UNITS; u++) begin
      wr_ready[u] <= rst_n && !units_stalled && ($urandom_range(99) < unit_ready_pct);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int u = 0; u < UNITS; u++) begin
        if (wr_valid[u] && wr_ready[u]) begin
          taken[u].push_back(wr[u]);
          entries[u][int'({wr[u].table_id, wr[u].index})] = wr[u].data;
        end
      end
      if (key_wr_valid) begin
        key_writes++;
      end
      if (doorbell_valid) begin
        doorbells[int'(doorbell_ring)] = doorbell_index;
        doorbell_count++;
      end
      if (tsf_wr_valid) begin
        tsf_written = tsf_wr;
        tsf_writes++;
      end
    end
  end

  // Answer table reads a few cycles after taking them
  function automatic logic [TBL_DATA_W-1:0] read_model(int unsigned reader,
                                                       logic [TBL_INDEX_W-1:0] index);
    int unsigned                  unit;
    table_e                       table_id;
    logic        [TBL_DATA_W-1:0] data;
    case (reader)
      0: begin
        unit = UNIT_AGG;
        table_id = TBL_STATION;
      end
      1: begin
        unit = UNIT_TBA;
        table_id = TBL_TX_SESS;
      end
      2: begin
        unit = UNIT_ROR;
        table_id = TBL_RX_SESS;
      end
      default: begin
        unit = UNIT_DMA;
        table_id = TBL_RING;
      end
    endcase
    data = entries[unit].exists(int'({table_id, index})) ? entries[unit][int'({table_id, index})] :
        '0;
    if (reader == 3) begin
      data[127:64] = '0;
      data[79:64]  = doorbells.exists(int'(index)) ? doorbells[int'(index)] : '0;
      data[95:80]  = 16'(index) * 16'd3 + 16'd1;
    end
    return data;
  endfunction

  always @(negedge clk) begin
    for (int i = 0; i < 4; i++) begin
      rd_data_valid[i] <= 1'b0;
      if (!rst_n) begin
        read_delay[i] = 0;
        rd_ready[i] <= 1'b0;
      end else if (read_delay[i] != 0) begin
        rd_ready[i] <= 1'b0;
        read_delay[i]--;
        if (read_delay[i] == 0) begin
          rd_data_valid[i] <= 1'b1;
          rd_data[i] <= read_model(i, rd_index[i]);
        end
      end else begin
        rd_ready[i] <= !units_stalled && ($urandom_range(99) < unit_ready_pct);
      end
    end
  end

  always @(posedge clk) begin
    for (int i = 0; i < 4; i++) begin
      if (rst_n && rd_valid[i] && rd_ready[i]) begin
        read_delay[i] = 1 + $urandom_range(4);
      end
    end
  end

  // Answer a key slot state read in the cycle after it, with the index in every word
  always @(posedge clk) begin
    key_rsp_valid <= rst_n && key_rd_valid;
    if (rst_n && key_rd_valid) begin
      key_rsp_data <= {4{32'(key_rd_index) ^ 32'h5EC0_0000}};
      key_reads++;
    end
  end

  // Keep staging error records in a queue that the register block drains
  stg_err_log_t stage_log[$];
  int unsigned inject_count = 0;
  logic [1:0] inject_seen[$];

  assign log_valid  = (stage_log.size() != 0);
  assign log_record = log_valid ? stage_log[0] : stg_err_log_t'($urandom);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_log.delete();
    end else begin
      if (log_valid && log_ready) begin
        void'(stage_log.pop_front());
      end
      if (inject_valid) begin
        inject_count++;
        inject_seen.push_back({inject_double, inject_rx});
      end
    end
  end

  // Count the TSF up once per microsecond
  always @(posedge clk) begin
    if (cycle % 320 == 0) tsf <= tsf + 64'd1;
  end

  // -------------------------------------------------------------------
  // Host model
  // -------------------------------------------------------------------

  bit random_response_ready = 1'b0;

  always @(negedge clk) begin
    if (random_response_ready) begin
      b_ready <= ($urandom_range(99) < 60);
      r_ready <= ($urandom_range(99) < 60);
    end else begin
      b_ready <= 1'b1;
      r_ready <= 1'b1;
    end
  end

  task automatic send_aw(input logic [15:0] addr);
    @(negedge clk);
    aw_valid = 1'b1;
    aw.addr  = addr;
    aw.prot  = 3'($urandom_range(7));
    #1;
    while (!aw_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    aw_valid = 1'b0;
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb);
    @(negedge clk);
    w_valid = 1'b1;
    w.data  = data;
    w.strb  = strb;
    #1;
    while (!w_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    w_valid = 1'b0;
  endtask

  task automatic take_b(output axi_resp_e resp);
    #1;
    while (!(b_valid && b_ready)) begin
      @(negedge clk);
      #1;
    end
    resp = b_resp;
    @(negedge clk);
  endtask

  task automatic write_strb(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output axi_resp_e resp);
    fork
      send_aw(addr);
      send_w(data, strb);
    join
    take_b(resp);
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data);
    axi_resp_e resp;
    write_strb(addr, data, 4'hF, resp);
    if (resp != AXI_RESP_OKAY) begin
      $display("error: write of %h to %h answered %0d", data, addr, resp);
      errors++;
    end
  endtask

  task automatic read_resp(input logic [15:0] addr, output logic [31:0] data,
                           output axi_resp_e resp);
    @(negedge clk);
    ar_valid = 1'b1;
    ar.addr  = addr;
    ar.prot  = 3'($urandom_range(7));
    #1;
    while (!ar_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    ar_valid = 1'b0;
    #1;
    while (!(r_valid && r_ready)) begin
      @(negedge clk);
      #1;
    end
    data = r.data;
    resp = r.resp;
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data);
    axi_resp_e resp;
    read_resp(addr, data, resp);
    if (resp != AXI_RESP_OKAY) begin
      $display("error: read of %h answered %0d", addr, resp);
      errors++;
    end
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] want, input string what);
    logic [31:0] got;
    read(addr, got);
    if (got !== want) begin
      $display("error: %s: read %h from %h, want %h", what, got, addr, want);
      errors++;
    end
  endtask

  task automatic wait_table_done(output logic [31:0] status);
    int unsigned polls = 0;
    do begin
      read(ADDR_TBL_STATUS, status);
      polls++;
    end while (status[0] && polls < 1000);
  endtask

  // -------------------------------------------------------------------
  // Register list from gen.py
  // -------------------------------------------------------------------

  typedef struct {
    logic [15:0] offset;
    int unsigned kind;
    logic [31:0] reset_value;
    logic [31:0] mask;
    bit          check_reset;
    string       name;
  } reg_t;

  localparam int unsigned KIND_RO = 0;
  localparam int unsigned KIND_RW = 1;
  localparam int unsigned KIND_W1C = 2;
  localparam int unsigned KIND_WO = 3;
  localparam int unsigned KIND_RC = 4;

  reg_t regs[$];

  task automatic load_regs();
    string       out;
    int          fd;
    reg_t        entry;
    int unsigned check;
    if (!$value$plusargs("out=%s", out)) begin
      $display("FAIL tb_clm_regs: no +out directory");
      $fatal(1);
    end
    fd = $fopen({out, "/regs_", BUILD_NAME, ".txt"}, "r");
    if (fd == 0) begin
      $display("FAIL tb_clm_regs: cannot open %s/regs_%s.txt", out, BUILD_NAME);
      $fatal(1);
    end
    while ($fscanf(
        fd,
        "%h %d %h %h %d %s\n",
        entry.offset,
        entry.kind,
        entry.reset_value,
        entry.mask,
        check,
        entry.name
    ) == 6) begin
      entry.check_reset = (check != 0);
      regs.push_back(entry);
    end
    $fclose(fd);
    $display("tb_clm_regs: %s build, %0d registers loaded", BUILD_NAME, regs.size());
  endtask

  task automatic check_reset_values(input string when);
    foreach (regs[i]) begin
      if (regs[i].check_reset) begin
        expect_read(regs[i].offset, regs[i].reset_value, {regs[i].name, " reset value ", when});
      end
    end
  endtask

  // -------------------------------------------------------------------
  // Tests
  // -------------------------------------------------------------------

  task automatic test_first_cycle();
    logic [31:0] data;
    axi_resp_e resp;

    // Offer a read while reset is still asserted and check it waits
    @(negedge clk);
    ar_valid = 1'b1;
    ar.addr  = 16'h0000;
    repeat (3) begin
      @(negedge clk);
      #1;
      if (ar_ready || aw_ready || w_ready) begin
        $display("error: a channel is ready in reset");
        errors++;
      end
    end
    rst_n = 1'b1;
    #1;
    if (ar_ready) begin
      $display("error: read address taken in the first cycle after reset");
      errors++;
    end
    while (!ar_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    ar_valid = 1'b0;
    #1;
    while (!r_valid) begin
      @(negedge clk);
      #1;
    end
    data = r.data;
    resp = r.resp;
    if (data != 32'h434C4D41 || resp != AXI_RESP_OKAY) begin
      $display("error: first read after reset gave %h response %0d", data, resp);
      errors++;
    end
    $display("tb_clm_regs: access in the first cycle after reset done");
  endtask

  task automatic test_every_register();
    logic [31:0] pattern;
    axi_resp_e resp;
    check_reset_values("after reset");
    $display("tb_clm_regs: %0d reset values checked", regs.size());
    foreach (regs[i]) begin
      if (regs[i].kind == KIND_RW && regs[i].mask != 0) begin
        for (int k = 0; k < 3; k++) begin
          pattern = (k == 0) ? 32'hFFFF_FFFF : (k == 1) ? 32'h0 : $urandom;
          write(regs[i].offset, pattern);
          expect_read(regs[i].offset, pattern & regs[i].mask, {regs[i].name, " read back"});
        end
      end else if (regs[i].kind == KIND_RO) begin
        write(regs[i].offset, 32'hA5A5_5A5A);
        if (regs[i].check_reset && regs[i].name != "TBL_STATUS" && regs[i].name != "IRQ_RAW") begin
          expect_read(regs[i].offset, regs[i].reset_value, {regs[i].name, " after a write"});
        end
      end else if (regs[i].kind == KIND_WO && regs[i].name != "TBL_CMD") begin
        expect_read(regs[i].offset, 32'h0, {regs[i].name, " reads zero"});
      end
    end
    $display("tb_clm_regs: every register written and read back");

    // Check the configuration bus against the registers
    write(16'h0100, 32'h3322_1100);
    write(16'h0104, 32'h0000_5544);
    write(16'h0148, 32'h0BC0_0532);
    write(16'h0110, 32'h5);
    if (cfg.own_addr != 48'h5544_3322_1100 || cfg.edca[AC_VI].aifsn != 4'd2 || cfg.edca[AC_VI].cwmin_exp != 4'd3
        || cfg.edca[AC_VI].cwmax_exp != 4'd5 || cfg.edca[AC_VI].txop_limit_us != 16'd3008
        || !cfg.tx_enable || cfg.rx_enable || !cfg.accept_group) begin
      $display("error: configuration bus does not follow the registers");
      errors++;
    end

    // Refuse partial strobes
    write(16'h0118, 32'h0);
    write_strb(16'h0118, 32'h1234, 4'h3, resp);
    if (resp != AXI_RESP_SLVERR) begin
      $display("error: partial strobe answered %0d", resp);
      errors++;
    end
    expect_read(16'h0118, 32'h0000_0000, "RTS_THRESHOLD after a partial write");
    $display("tb_clm_regs: configuration bus and strobes checked");
  endtask

  task automatic test_unmapped();
    logic [15:0] holes[$] = '{
        16'h0002,
        16'h000C,
        16'h00FC,
        16'h013C,
        16'h0158,
        16'h0208,
        16'h0320,
        16'h0420,
        16'h0530,
        16'h053C,
        16'h0558,
        16'h05FC,
        16'h0650,
        16'h0FFC,
        16'h1002,
        16'h1838,
        16'h1FFC,
        16'h8000,
        16'hFFFC
    };
    logic [31:0] data;
    axi_resp_e resp;
    if (SMALL_BUILD) begin
      holes.push_back(ADDR_RING_BASE + 16'(8 * (AC_NUM + SESSIONS)));
      holes.push_back(ADDR_RING_BASE + 16'(8 * (AC_NUM + SESSIONS) + 4));
      holes.push_back(ADDR_RING_BASE + 16'(8 * 259));
    end
    foreach (holes[i]) begin
      read_resp(holes[i], data, resp);
      if (resp != AXI_RESP_SLVERR || data != 0) begin
        $display("error: read of unmapped %h answered %0d data %h", holes[i], resp, data);
        errors++;
      end
      write_strb(holes[i], 32'hDEAD_BEEF, 4'hF, resp);
      if (resp != AXI_RESP_SLVERR) begin
        $display("error: write of unmapped %h answered %0d", holes[i], resp);
        errors++;
      end
    end
    // Past the station counters, and the unused eighth word of each station
    holes.push_back(ADDR_CNT_STA_BASE + 16'(32 * STATIONS));
    holes.push_back(ADDR_CNT_STA_BASE + 16'h001C);
    holes.push_back(ADDR_CNT_STA_BASE + 16'(32 * (STATIONS - 1) + 28));
    holes.push_back(ADDR_CNT_STA_BASE + 16'h0006);
    for (int k = 0; k < 200; k++) begin
      automatic logic [15:0] addr = 16'($urandom_range(16'h3000, 16'hFFFF));
      read_resp(addr, data, resp);
      if (resp != AXI_RESP_SLVERR) begin
        $display("error: read of unmapped %h answered %0d", addr, resp);
        errors++;
      end
    end
    $display("tb_clm_regs: %0d unmapped addresses answered SLVERR", holes.size() + 200);
  endtask

  task automatic test_tsf();
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] tsf_start;
    tsf_start = tsf;
    read(ADDR_TSF_LO, low);
    repeat (700) @(posedge clk);
    read(ADDR_TSF_HI, high);
    if ({high, low} < tsf_start || {high, low} > tsf_start + 64'd2 || high != 32'd1 && high != 32'd2) begin
      $display("error: TSF pair %h %h around %h", high, low, tsf_start);
      errors++;
    end

    // Take the high word as it was at the low read
    tsf = 64'h0000_0005_FFFF_FFF0;
    read(ADDR_TSF_LO, low);
    tsf = 64'h0000_0006_0000_0010;
    read(ADDR_TSF_HI, high);
    if (high != 32'd5) begin
      $display("error: TSF high word %h not the one captured at the low read", high);
      errors++;
    end

    write(ADDR_TSF_LO, 32'h89AB_CDEF);
    write(ADDR_TSF_HI, 32'h0123_4567);
    repeat (2) @(posedge clk);
    if (tsf_writes != 1 || tsf_written != 64'h0123_4567_89AB_CDEF) begin
      $display("error: TSF write gave %0d writes of %h", tsf_writes, tsf_written);
      errors++;
    end
    $display("tb_clm_regs: TSF read pair and write checked");
  endtask

  task automatic test_rings();
    logic [31:0] data;
    int unsigned rings[$] = '{0, 3, 4, AC_NUM + SESSIONS - 1, 260, 261, 262};
    if (!SMALL_BUILD) rings.push_back(100);
    foreach (rings[i]) begin
      write(ADDR_RING_BASE + 16'(8 * rings[i]), 32'h0001_0000 + rings[i] * 7);
    end
    repeat (2) @(posedge clk);
    if (doorbell_count != rings.size()) begin
      $display("error: %0d doorbells for %0d writes", doorbell_count, rings.size());
      errors++;
    end
    foreach (rings[i]) begin
      if (!doorbells.exists(rings[i]) || doorbells[rings[i]] != 16'(rings[i] * 7)) begin
        $display("error: doorbell of ring %0d missing or wrong", rings[i]);
        errors++;
      end
      expect_read(ADDR_RING_BASE + 16'(8 * rings[i]), 32'(rings[i] * 7), "ring host index");
      expect_read(ADDR_RING_BASE + 16'(8 * rings[i] + 4), 32'(rings[i] * 3 + 1),
                  "ring hardware index");
    end
    write(ADDR_RING_BASE + 16'(8 * 5 + 4), 32'h55);
    if (doorbell_count != rings.size()) begin
      $display("error: a hardware index write rang a doorbell");
      errors++;
    end
    $display("tb_clm_regs: doorbells and ring index read-back checked on %0d rings", rings.size());
  endtask

  task automatic table_command(input int unsigned table_id, input int unsigned index,
                               input logic [31:0] command, output logic [31:0] status);
    write(ADDR_TBL_TABLE, table_id);
    write(ADDR_TBL_INDEX, index);
    write(ADDR_TBL_CMD, command);
    wait_table_done(status);
  endtask

  task automatic test_tables();
    logic [31:0] status;
    logic [127:0] data;
    int unsigned owners[4][$] = '{
        '{UNIT_AGG, UNIT_DAG},
        '{UNIT_TBA, UNIT_AGG, UNIT_DMA},
        '{UNIT_ROR, UNIT_DAG},
        '{UNIT_DMA}
    };
    int unsigned indices[4] = '{STATIONS - 1, SESSIONS - 1, 3, 262};
    unit_ready_pct = 30;
    for (int t = 0; t < 4; t++) begin
      data = {$urandom, $urandom, $urandom, $urandom};
      for (int k = 0; k < 4; k++) write(ADDR_TBL_DATA0 + 16'(4 * k), data[32*k+:32]);
      for (int u = 0; u < UNITS; u++) taken[u].delete();
      table_command(t, indices[t], 32'h1, status);
      if (status[2:0] != 3'b010) begin
        $display("error: table %0d write status %h", t, status);
        errors++;
      end
      for (int u = 0; u < UNITS; u++) begin
        automatic bit owner = 1'b0;
        foreach (owners[t][j]) if (owners[t][j] == u) owner = 1'b1;
        if (owner && (taken[u].size() != 1 || taken[u][0].data != data || int'(taken[u][0].index) != indices[t]
            || taken[u][0].table_id != table_e'(t))) begin
          $display("error: table %0d write did not reach unit %0d intact", t, u);
          errors++;
        end
        if (!owner && taken[u].size() != 0) begin
          $display("error: table %0d write reached unit %0d", t, u);
          errors++;
        end
      end

      // Clear the data words and read the entry back
      for (int k = 0; k < 4; k++) write(ADDR_TBL_DATA0 + 16'(4 * k), 32'h0);
      table_command(t, indices[t], 32'h2, status);
      if (status[2:0] != 3'b010) begin
        $display("error: table %0d read status %h", t, status);
        errors++;
      end
      if (t == 3) begin
        data[127:64] = {32'h0, 16'(262 * 3 + 1), 16'(262 * 7)};
      end
      for (int k = 0; k < 4; k++)
      expect_read(ADDR_TBL_DATA0 + 16'(4 * k), data[32*k+:32], "table read back");
    end
    $display("tb_clm_regs: table writes reach their owners and read back");

    // Refuse bad commands
    table_command(0, STATIONS, 32'h1, status);
    if (status[2:0] != 3'b100) begin
      $display("error: station %0d status %h", STATIONS, status);
      errors++;
    end
    table_command(1, 3, 32'h3, status);
    if (status[2:0] != 3'b100) begin
      $display("error: both commands status %h", status);
      errors++;
    end
    table_command(6, 0, 32'h1, status);
    if (status[2:0] != 3'b100) begin
      $display("error: table 6 status %h", status);
      errors++;
    end

    // Key halves take writes only, and a slot control word takes writes and reads of the build
    table_command(int'(TBL_KEY), 512, 32'h1, status);
    if (status[2:0] != 3'b010 || key_writes != 1 || key_wr.table_id != TBL_KEY) begin
      $display("error: key half write status %h, %0d key writes", status, key_writes);
      errors++;
    end
    table_command(int'(TBL_KEY_CTRL), 2 * STATIONS + 3, 32'h1, status);
    if (status[2:0] != 3'b010 || key_writes != 2 || key_wr.table_id != TBL_KEY_CTRL) begin
      $display("error: key slot write status %h, %0d key writes", status, key_writes);
      errors++;
    end
    table_command(int'(TBL_KEY_CTRL), 2 * STATIONS + 4, 32'h1, status);
    if (status[2:0] != 3'b100) begin
      $display("error: key slot %0d status %h", 2 * STATIONS + 4, status);
      errors++;
    end
    table_command(int'(TBL_KEY), 3, 32'h2, status);
    if (status[2:0] != 3'b100 || key_reads != 0) begin
      $display("error: key half read status %h, %0d key reads", status, key_reads);
      errors++;
    end
    table_command(int'(TBL_KEY_CTRL), 2 * STATIONS + 2, 32'h2, status);
    read(ADDR_TBL_DATA0 + 16'd12, data[127:96]);
    if (status[2:0] != 3'b010 || key_writes != 2 || key_reads != 1 ||
        data[127:96] != (32'(2 * STATIONS + 2) ^ 32'h5EC0_0000)) begin
      $display("error: key slot state read status %h data %h, %0d key reads", status,
               data[127:96], key_reads);
      errors++;
    end
    table_command(3, 300, 32'h2, status);
    if (status[2:0] != 3'b100) begin
      $display("error: ring 300 status %h", status);
      errors++;
    end

    // Refuse a command while one is in progress
    units_stalled = 1'b1;
    write(ADDR_TBL_TABLE, 2);
    write(ADDR_TBL_INDEX, 9);
    write(ADDR_TBL_CMD, 32'h1);
    expect_read(ADDR_TBL_STATUS, 32'h1, "status while busy");
    write(ADDR_TBL_CMD, 32'h2);
    expect_read(ADDR_TBL_STATUS, 32'h5, "status after a refused command");
    units_stalled = 1'b0;
    wait_table_done(status);
    if (status[2:0] != 3'b110) begin
      $display("error: status after the stalled command %h", status);
      errors++;
    end
    unit_ready_pct = 100;
    $display("tb_clm_regs: refused table commands checked");
  endtask

  task automatic test_interrupts();
    logic [31:0] data;

    // Raise each event and clear it
    write(ADDR_IRQ_MASK, 32'h3F);
    write(ADDR_IRQ_COAL_TX, 32'h1);
    write(ADDR_IRQ_COAL_RX, 32'h1);
    @(negedge clk);
    dma_event[DMA_EV_TX_CPL] = 1'b1;
    dma_event[DMA_EV_DESC_ERR] = 1'b1;
    err_ring = 9'd261;
    cry_event[CRY_REG_EV_MIC_FAIL] = 1'b1;
    @(negedge clk);
    dma_event = '0;
    cry_event = '0;
    @(negedge clk);
    if (!irq) begin
      $display("error: interrupt not raised");
      errors++;
    end
    expect_read(ADDR_IRQ_RAW, 32'h15, "raw status");
    expect_read(ADDR_IRQ_ERR_RING, 32'h8000_0105, "error ring");
    write(ADDR_IRQ_MASK, 32'h04);
    expect_read(ADDR_IRQ_STATUS, 32'h04, "masked status");
    write(ADDR_IRQ_STATUS, 32'h04);
    expect_read(ADDR_IRQ_RAW, 32'h11, "raw status after a clear");
    @(negedge clk);
    if (irq) begin
      $display("error: interrupt still raised with every enabled bit clear");
      errors++;
    end
    write(ADDR_IRQ_STATUS, 32'h10);
    expect_read(ADDR_IRQ_RAW, 32'h01, "a clear of a masked bit");
    write(ADDR_IRQ_MASK, 32'h3F);
    write(ADDR_IRQ_STATUS, 32'h3F);
    expect_read(ADDR_IRQ_RAW, 32'h0, "raw status after clearing all");

    // Set and clear in one cycle, the set wins
    fork
      write(ADDR_IRQ_STATUS, 32'h20);
      begin
        @(posedge u_dut.write_fire);
        @(negedge clk);
        stg_event[STG_REG_EV_ECC_UNCORR] = 1'b1;
        #1;
        if (!u_dut.write_apply) begin
          $display("error: event not aligned with the status clear");
          errors++;
        end
        @(negedge clk);
        stg_event = '0;
      end
    join
    expect_read(ADDR_IRQ_RAW, 32'h20, "set against clear");
    write(ADDR_IRQ_STATUS, 32'h20);
    $display("tb_clm_regs: interrupt status, mask, raw and set-wins checked");

    // Coalesce three completions, then one by the timer
    write(ADDR_IRQ_COAL_RX, 32'h0000_0003);
    for (int k = 0; k < 3; k++) begin
      expect_read(ADDR_IRQ_RAW, 32'h0, "before the third completion");
      @(negedge clk);
      dma_event[DMA_EV_RX_CPL] = 1'b1;
      @(negedge clk);
      dma_event = '0;
    end
    expect_read(ADDR_IRQ_RAW, 32'h2, "after the third completion");
    write(ADDR_IRQ_STATUS, 32'h2);
    write(ADDR_IRQ_COAL_RX, 32'h0005_0010);
    @(negedge clk);
    dma_event[DMA_EV_RX_CPL] = 1'b1;
    @(negedge clk);
    dma_event = '0;
    repeat (320 * 3) @(posedge clk);
    expect_read(ADDR_IRQ_RAW, 32'h0, "before the timer");
    repeat (320 * 3) @(posedge clk);
    expect_read(ADDR_IRQ_RAW, 32'h2, "after the timer");
    write(ADDR_IRQ_STATUS, 32'h3F);
    $display("tb_clm_regs: coalescing by count and by timer checked");
  endtask

  task automatic test_counters();
    logic [31:0] data;
    for (int k = 0; k < 5; k++) begin
      @(negedge clk);
      cnt_err.bad_fcs = 1'b1;
      dag_event[DAG_EV_NO_SPACE] = (k < 2);
      tba_event[TBA_REG_EV_DROP] = 1'b1;
      @(negedge clk);
      cnt_err   = '0;
      dag_event = '0;
      tba_event = '0;
    end
    expect_read(ADDR_CNT_BAD_FCS, 32'd5, "bad FCS count");
    expect_read(ADDR_CNT_BAD_FCS + 16'hC, 32'd2, "no-buffer count");
    expect_read(ADDR_CNT_BAD_FCS + 16'h18, 32'd5, "drop count");
    expect_read(ADDR_CNT_BAD_FCS + 16'h4, 32'd0, "bad delimiter count");

    // Clear with an event in the same cycle, which counts after the clear
    fork
      write(ADDR_CNT_BAD_FCS, 32'h0);
      begin
        @(posedge u_dut.write_fire);
        @(negedge clk);
        cnt_err.bad_fcs = 1'b1;
        #1;
        if (!u_dut.write_apply) begin
          $display("error: event not aligned with the counter clear");
          errors++;
        end
        @(negedge clk);
        cnt_err = '0;
      end
    join
    expect_read(ADDR_CNT_BAD_FCS, 32'd1, "count after clear with an event");
    write(ADDR_CNT_BAD_FCS + 16'h18, 32'h1234);
    expect_read(ADDR_CNT_BAD_FCS + 16'h18, 32'd0, "drop count after clear");
    $display("tb_clm_regs: counters and clear against an event checked");
  endtask

  task automatic test_response_counters();
    int unsigned want[RSP_EV_W] = '{0, 0, 0, 0};
    for (int k = 0; k < 12; k++) begin
      @(negedge clk);
      rsp_event = RSP_EV_W'($urandom);
      for (int b = 0; b < RSP_EV_W; b++) want[b] += rsp_event[b];
      @(negedge clk);
      rsp_event = '0;
    end
    for (int b = 0; b < RSP_EV_W; b++) begin
      expect_read(ADDR_CNT_ACK_SENT + 16'(4 * b), 32'(want[b]), "response counter");
    end
    write(ADDR_CNT_ACK_SENT + 16'h8, 32'h0);
    expect_read(ADDR_CNT_ACK_SENT + 16'h8, 32'd0, "block-ack counter after clear");
    expect_read(ADDR_CNT_ACK_SENT, 32'(want[RSP_EV_ACK]), "ACK counter after another clear");
    $display("tb_clm_regs: response counters checked");
  endtask

  // Per-station counters under random simultaneous events
  int unsigned sta_want          [int] [STA_COUNTERS];
  int          sess_station      [int];
  int unsigned merged_cycles = 0;
  int unsigned rx_held_cycles = 0;
  int unsigned rx_last_station = 0;
  int unsigned rx_taken_count = 0;
  logic        rx_taken_q = 1'b0;

  // Note receive completions taken, as the DMA holds one until the counters take it
  always @(posedge clk) begin
    if (rst_n && u_dut.u_count.rx_merge) merged_cycles++;
    rx_taken_q <= cnt_rx_valid && cnt_rx_ready;
    if (cnt_rx_valid && cnt_rx_ready) rx_taken_count++;
    if (cnt_rx_valid && !cnt_rx_ready) rx_held_cycles++;
  end

  function automatic logic [15:0] sta_addr(input int unsigned station, input int unsigned index);
    return ADDR_CNT_STA_BASE + 16'(32 * station + 4 * index);
  endfunction

  task automatic set_session_station(input int unsigned session, input int unsigned station);
    tx_sess_entry_t entry;
    logic [127:0] data;
    logic [31:0] status;
    entry = '0;
    entry.valid = 1'b1;
    entry.station = STA_W'(station);
    entry.win_size = 7'd64;
    data = 128'(entry);
    write(ADDR_TBL_TABLE, 32'(TBL_TX_SESS));
    write(ADDR_TBL_INDEX, 32'(session));
    for (int i = 0; i < 4; i++) write(ADDR_TBL_DATA0 + 16'(4 * i), data[32*i+:32]);
    write(ADDR_TBL_CMD, 32'h1);
    wait_table_done(status);
    sess_station[session] = station;
  endtask

  // Drive one cycle of random events and add them to the expected counts
  task automatic drive_station_events(input int unsigned sessions_used, input int unsigned tx_gap,
                                      input int unsigned rx_gap, ref int unsigned tx_wait,
                                      ref int unsigned rx_wait, input int rx_station = -1,
                                      input int unsigned rx_percent = 60,
                                      input int unsigned tx_percent = 60);
    bit rx_busy;
    @(negedge clk);
    rx_busy = cnt_rx_valid && !rx_taken_q;
    cnt_tx_valid = 1'b0;
    if (!rx_busy) cnt_rx_valid = 1'b0;
    cnt_ac = '0;
    if (tx_wait != 0) tx_wait--;
    if (rx_wait != 0) rx_wait--;
    if (tx_wait == 0 && $urandom_range(99) < tx_percent) begin
      int unsigned session;
      session = $urandom_range(sessions_used - 1);
      cnt_tx_valid = 1'b1;
      cnt_tx = '0;
      cnt_tx.txq.is_session = ($urandom_range(9) != 0);
      cnt_tx.txq.session = SESS_W'(session);
      cnt_tx.status = tx_status_e'($urandom_range(99) < 70 ? 0 : $urandom_range(1, 7));
      cnt_tx.retries = 4'($urandom_range(15));
      cnt_tx.octets = MPDU_LEN_W'($urandom_range(11454, 30));
      // A category ring completion counts for the station it names, if
      // any, and a session completion for the station its MPDU was sent to
      if (!cnt_tx.txq.is_session) begin
        cnt_tx.station_known = ($urandom_range(1) != 0);
        cnt_tx.station = STA_W'($urandom_range(STATIONS - 1));
      end else begin
        cnt_tx.station = STA_W'(sess_station.exists(session) ? sess_station[session] :
                                                                 $urandom_range(STATIONS - 1));
      end
      if (cnt_tx.txq.is_session || cnt_tx.station_known) begin
        int unsigned sta;
        sta = int'(cnt_tx.station);
        if (cnt_tx.status == TXS_OK) begin
          sta_want[sta][0]++;
          sta_want[sta][1] += cnt_tx.octets;
        end else begin
          sta_want[sta][3]++;
        end
        sta_want[sta][2] += cnt_tx.retries;
      end
      tx_wait = tx_gap;
    end
    if (!rx_busy && rx_wait == 0 && $urandom_range(99) < rx_percent) begin
      cnt_rx_valid = 1'b1;
      cnt_rx = '0;
      // Station -2 changes the station with every completion
      if (rx_station == -2) begin
        rx_last_station = (rx_last_station + 1 + $urandom_range(STATIONS - 2)) % STATIONS;
        cnt_rx.station = STA_W'(rx_last_station);
      end else begin
        cnt_rx.station = STA_W'(rx_station < 0 ? $urandom_range(STATIONS - 1) : rx_station);
      end
      cnt_rx.status = rx_status_e'($urandom_range(99) < 80 ? 0 : $urandom_range(1, 7));
      cnt_rx.octets = MPDU_LEN_W'($urandom_range(11450, 24));
      if (cnt_rx.status == RXS_OK) begin
        sta_want[int'(cnt_rx.station)][5]++;
        sta_want[int'(cnt_rx.station)][6] += cnt_rx.octets;
      end
      rx_wait = rx_gap;
    end
    if ($urandom_range(99) < 5) begin
      int unsigned session;
      session = $urandom_range(sessions_used - 1);
      cnt_ac.session_timeout = 1'b1;
      cnt_ac.session_timeout_txq.is_session = 1'b1;
      cnt_ac.session_timeout_txq.session = SESS_W'(session);
      if (sess_station.exists(session)) sta_want[sess_station[session]][4]++;
    end
  endtask

  task automatic end_station_events();
    @(negedge clk);
    cnt_tx_valid = 1'b0;
    while (cnt_rx_valid && !rx_taken_q) @(negedge clk);
    cnt_rx_valid = 1'b0;
    cnt_ac = '0;
    repeat (16) @(negedge clk);
  endtask

  task automatic check_station_counts(input string when);
    for (int sta = 0; sta < STATIONS; sta++) begin
      for (int k = 0; k < STA_COUNTERS; k++) begin
        int unsigned want;
        want = sta_want.exists(sta) ? sta_want[sta][k] : 0;
        expect_read(sta_addr(sta, k), want, $sformatf("station %0d counter %0d %s", sta, k, when));
      end
    end
  endtask

  task automatic test_station_counters();
    int unsigned tx_wait = 0;
    int unsigned rx_wait = 0;
    int unsigned sessions_used;
    logic [31:0] seen[int];
    sessions_used = 6;
    sta_want.delete();
    sess_station.delete();

    // Sessions 0 to 4 on three stations, so updates of one station meet in the pipeline
    for (int s = 0; s < 5; s++) set_session_station(s, (s % 3) + 1);
    check_station_counts("after reset");

    // Completions every third cycle, receptions every second, timeouts now and then
    for (int n = 0; n < 3000; n++) drive_station_events(sessions_used, 3, 2, tx_wait, rx_wait);
    end_station_events();
    check_station_counts("after random events");
    $display("tb_clm_regs: station counters match after 3000 cycles of random events");

    // Reads during traffic never go backwards and the final count is exact
    fork
      begin
        for (int n = 0; n < 1500; n++) drive_station_events(sessions_used, 3, 2, tx_wait, rx_wait);
        end_station_events();
      end
      begin
        for (int n = 0; n < 60; n++) begin
          logic [31:0] got;
          int key;
          key = $urandom_range(3 * STA_COUNTERS - 1);
          read(sta_addr(1 + key / STA_COUNTERS, key % STA_COUNTERS), got);
          if (seen.exists(key) && got < seen[key]) begin
            $display("error: station counter %0d went back from %0d to %0d", key, seen[key], got);
            errors++;
          end
          seen[key] = got;
        end
      end
    join
    check_station_counts("after reads in traffic");

    // Receive completions every cycle for one station, beside transmit
    // completions, so the receive queue fills and later events merge
    for (int n = 0; n < 2000; n++) begin
      drive_station_events(sessions_used, 3, 1, tx_wait, rx_wait, 2, 100);
    end
    end_station_events();
    check_station_counts("after a receive burst of one station");
    $display("tb_clm_regs: %0d cycles with merged receive events", merged_cycles);

    // A clear meets an event of the same counter, which counts after it
    fork
      write(sta_addr(2, 0), 32'h0);
      begin
        @(posedge u_dut.write_fire);
        @(negedge clk);
        cnt_tx_valid = 1'b1;
        cnt_tx = '0;
        cnt_tx.txq.is_session = 1'b1;
        cnt_tx.txq.session = SESS_W'(1);
        cnt_tx.station = STA_W'(2);
        cnt_tx.status = TXS_OK;
        cnt_tx.octets = MPDU_LEN_W'(100);
        @(negedge clk);
        cnt_tx_valid = 1'b0;
      end
    join
    repeat (8) @(negedge clk);
    sta_want[2][0] = 1;
    sta_want[2][1] += 100;
    check_station_counts("after a clear with an event");

    // A read and a clear of one counter in the same cycle: the read comes first
    fork
      expect_read(sta_addr(3, 5), sta_want[3][5], "read beside a clear");
      write(sta_addr(3, 5), 32'h0);
    join
    sta_want[3][5] = 0;
    check_station_counts("after a read beside a clear");
    $display("tb_clm_regs: station counter reads and clears against events checked");
  endtask

  // Worst load: a receive completion of another station every cycle, a
  // transmit completion every fourth cycle, session timeouts and host reads
  task automatic test_counter_worst_load();
    int unsigned tx_wait = 0;
    int unsigned rx_wait = 0;
    int unsigned held_before;
    int unsigned taken_before;
    int unsigned cycles;
    $display("tb_clm_regs: worst counter load");
    held_before = rx_held_cycles;
    taken_before = rx_taken_count;
    cycles = 4000;
    fork
      begin
        for (int n = 0; n < cycles; n++) begin
          drive_station_events(6, 3, 0, tx_wait, rx_wait, -2, 100, 100);
        end
        end_station_events();
      end
      begin
        for (int n = 0; n < 150; n++) begin
          logic [31:0] got;
          read(sta_addr($urandom_range(STATIONS - 1), $urandom_range(STA_COUNTERS - 1)), got);
        end
      end
    join
    check_station_counts("after the worst load");
    if (rx_held_cycles == held_before) begin
      $display("error: the worst load never held a receive completion back");
      errors++;
    end
    $display("tb_clm_regs: worst load kept every event, %0d receive completions in %0d cycles, %0d cycles held",
             rx_taken_count - taken_before, cycles, rx_held_cycles - held_before);
  endtask

  // Completions of the earlier use of a session still arrive while its entry
  // is written for another station, and count for the station they were sent to
  task automatic test_session_rewrite();
    int unsigned old_station;
    int unsigned new_station;
    int unsigned sent;
    bit writing;
    old_station = 1;
    new_station = 4;
    set_session_station(0, old_station);
    sent = 0;
    writing = 1'b1;
    fork
      begin
        set_session_station(0, new_station);
        writing = 1'b0;
      end
      while (writing || sent < 8) begin
        repeat (3) @(negedge clk);
        @(negedge clk);
        cnt_tx_valid = 1'b1;
        cnt_tx = '0;
        cnt_tx.txq.is_session = 1'b1;
        cnt_tx.txq.session = SESS_W'(0);
        cnt_tx.station = STA_W'(writing ? old_station : new_station);
        cnt_tx.status = (sent % 3 == 0) ? TXS_RETRY_LIMIT : TXS_OK;
        cnt_tx.retries = 4'(sent % 5);
        cnt_tx.octets = MPDU_LEN_W'(200 + sent);
        if (cnt_tx.status == TXS_OK) begin
          sta_want[int'(cnt_tx.station)][0]++;
          sta_want[int'(cnt_tx.station)][1] += cnt_tx.octets;
        end else begin
          sta_want[int'(cnt_tx.station)][3]++;
        end
        sta_want[int'(cnt_tx.station)][2] += cnt_tx.retries;
        sent++;
        @(negedge clk);
        cnt_tx_valid = 1'b0;
      end
    join
    end_station_events();
    check_station_counts("after a session rewrite in traffic");
    $display("tb_clm_regs: %0d completions across a session rewrite counted for their stations", sent);
  endtask

  // Follow a transmit session write command from its AXI take to its last owner. The session is
  // held from the cycle after the take, the later of the address and data handshakes, until the
  // cycle after the last owner takes the entry, and at no other time.
  bit                   hold_aw_got = 1'b0;
  bit                   hold_w_got = 1'b0;
  bit                   hold_due = 1'b0;
  bit                   hold_watch = 1'b0;
  logic [UNITS-1:0]     hold_owners = '0;
  logic [SESS_W-1:0]    hold_index;
  int unsigned          hold_errors = 0;
  int unsigned          hold_cycles = 0;
  logic                 hold_drop_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n && hold_watch) begin
      automatic bit aw_now = aw_valid && aw_ready;
      automatic bit w_now = w_valid && w_ready;
      automatic logic [UNITS-1:0] owners = hold_owners;
      if (hold_due) begin
        hold_cycles++;
        if (!sess_hold.valid || (!sess_hold.all && (sess_hold.session != hold_index))) begin
          hold_errors++;
          $display("error: session %0d not held in cycle %0d of its write", hold_index, hold_cycles);
        end
      end else if (sess_hold.valid) begin
        hold_errors++;
        $display("error: session hold %p outside a session write command", sess_hold);
      end
      for (int u = 0; u < UNITS; u++) begin
        if (wr_valid[u] && wr_ready[u]) owners[u] = 1'b0;
      end
      hold_owners <= owners;
      if (hold_due && (owners == '0)) begin
        hold_due <= 1'b0;
      end
      if ((aw_now || hold_aw_got) && (w_now || hold_w_got) && (aw_now || w_now)) begin
        hold_aw_got <= 1'b0;
        hold_w_got <= 1'b0;
        hold_due <= 1'b1;
        hold_cycles = 0;
        hold_owners <= '0;
        hold_owners[UNIT_TBA] <= 1'b1;
        hold_owners[UNIT_AGG] <= 1'b1;
        hold_owners[UNIT_DMA] <= 1'b1;
      end else begin
        if (aw_now) hold_aw_got <= 1'b1;
        if (w_now) hold_w_got <= 1'b1;
      end
    end
  end

  task automatic test_session_hold();
    logic [31:0] status;
    $display("tb_clm_regs: session hold from the take of a session write to its last owner");
    hold_index = SESS_W'(SESSIONS - 2);
    write(ADDR_TBL_TABLE, 32'(TBL_TX_SESS));
    write(ADDR_TBL_INDEX, 32'(hold_index));
    unit_ready_pct = 30;
    for (int gap = -2; gap <= 2; gap++) begin
      @(negedge clk);
      hold_watch = 1'b1;
      units_stalled = 1'b1;
      fork
        begin
          if (gap < 0) repeat (-gap) @(negedge clk);
          send_aw(ADDR_TBL_CMD);
        end
        begin
          if (gap > 0) repeat (gap) @(negedge clk);
          send_w(32'h1, 4'hF);
        end
      join
      repeat (12) @(negedge clk);
      units_stalled = 1'b0;
      wait_table_done(status);
      repeat (4) @(negedge clk);
      if (status[2:0] != 3'b010) begin
        $display("error: session write status %h", status);
        errors++;
      end
    end
    hold_watch = 1'b0;
    unit_ready_pct = 100;
    if (hold_errors != 0) begin
      errors++;
    end
    $display("tb_clm_regs: session hold checked over 5 session writes, %0d errors", hold_errors);
  endtask

  // Per-category and error counters in flops
  task automatic test_flat_counters();
    int unsigned want[FLAT_COUNTERS];
    foreach (want[i]) want[i] = 0;
    for (int n = 0; n < 400; n++) begin
      @(negedge clk);
      cnt_ac = '0;
      cnt_err = '0;
      cnt_ac.txop_won = AC_NUM'($urandom);
      cnt_ac.internal_collision = AC_NUM'($urandom);
      cnt_ac.rts_fail = AC_NUM'($urandom);
      cnt_ac.response_timeout = AC_NUM'($urandom);
      cnt_ac.foreign_ignored = AC_NUM'($urandom);
      cnt_err.ecc_uncorr = 2'($urandom);
      cnt_err.replay = 1'($urandom);
      cnt_err.mic_fail = 1'($urandom);
      cnt_err.mic_short = 1'($urandom);
      cnt_err.dma_error = CNT_DMA_ERR_W'($urandom);
      want[0] += $countones(cnt_err.ecc_uncorr);
      want[1] += cnt_err.replay;
      want[2] += cnt_err.mic_fail + cnt_err.mic_short;
      want[3] += $countones(cnt_err.dma_error);
      for (int ac = 0; ac < AC_NUM; ac++) begin
        want[4+ac] += cnt_ac.txop_won[ac];
        want[8+ac] += cnt_ac.internal_collision[ac];
        want[12+ac] += cnt_ac.rts_fail[ac];
        want[16+ac] += cnt_ac.response_timeout[ac];
        want[20+ac] += cnt_ac.foreign_ignored[ac];
      end
    end
    @(negedge clk);
    cnt_ac  = '0;
    cnt_err = '0;
    for (int i = 0; i < 4; i++) begin
      expect_read(ADDR_CNT_ECC_UNCORR + 16'(4 * i), want[i], $sformatf("error counter %0d", i));
    end
    for (int i = 0; i < 20; i++) begin
      expect_read(ADDR_CNT_AC_BASE + 16'(4 * i), want[4+i], $sformatf("category counter %0d", i));
    end
    write(ADDR_CNT_AC_BASE + 16'h8, 32'h0);
    expect_read(ADDR_CNT_AC_BASE + 16'h8, 32'h0, "category counter after clear");
    expect_read(ADDR_CNT_AC_BASE + 16'h4, want[5], "next category counter after the clear");
    $display("tb_clm_regs: per-category and error counters checked");
  endtask

  // Make a record with every field random
  function automatic stg_err_log_t random_record();
    stg_err_log_t record;
    record.rx = 1'($urandom);
    record.scrub = 1'($urandom);
    record.word = STG_RX_WORD_W'($urandom);
    record.syndrome = 14'($urandom_range(1, 16383));
    record.uncorrectable = 1'($urandom);
    record.written = record.scrub && !record.uncorrectable && 1'($urandom);
    return record;
  endfunction

  // Expected ECC_LOG word of a record, from the field table of the document
  function automatic logic [31:0] log_word(stg_err_log_t record);
    return {
      1'b1, 11'd0, record.written, record.uncorrectable, record.scrub, record.rx, 2'd0, record.word
    };
  endfunction

  // Issue reads of one address in every cycle the port allows
  task automatic stream_reads(input logic [15:0] addr, input int unsigned count,
                              output logic [31:0] data[$]);
    int unsigned sent = 0;
    data.delete();
    @(negedge clk);
    ar_valid = 1'b1;
    ar.addr  = addr;
    while (data.size() < count) begin
      #1;
      if (ar_valid && ar_ready) sent++;
      if (r_valid && r_ready) begin
        data.push_back(r.data);
        if (r.resp != AXI_RESP_OKAY) begin
          $display("error: streamed read of %h answered %0d", addr, r.resp);
          errors++;
        end
      end
      @(negedge clk);
      if (sent == count) ar_valid = 1'b0;
    end
  endtask

  task automatic test_ecc();
    logic [31:0] data[$];
    logic [31:0] value;
    stg_err_log_t records[$];
    int unsigned produced = 0;
    int unsigned consumed = 0;
    int unsigned empties = 0;

    // Drive the scrub interval
    write(ADDR_ECC_SCRUB, 32'hFFFF_1234);
    @(negedge clk);
    if (scrub_interval != 16'h1234) begin
      $display("error: scrub interval output %h", scrub_interval);
      errors++;
    end
    write(ADDR_ECC_SCRUB, 32'h0000_0100);

    // Pass one injection command per write
    inject_count = 0;
    inject_seen.delete();
    for (int k = 0; k < 4; k++) write(ADDR_ECC_INJECT, 32'hFFFF_FFF0 | 32'(k));
    repeat (2) @(negedge clk);
    if (inject_count != 4) begin
      $display("error: %0d injection cycles for 4 writes", inject_count);
      errors++;
    end
    foreach (inject_seen[k]) begin
      if (inject_seen[k] != 2'(k)) begin
        $display("error: injection %0d gave double %b rx %b", k, inject_seen[k][1],
                 inject_seen[k][0]);
        errors++;
      end
    end
    expect_read(ADDR_ECC_INJECT, 32'h0, "ECC_INJECT reads zero");
    $display("tb_clm_regs: scrub interval and injection commands checked");

    // Read an empty log
    expect_read(ADDR_ECC_LOG, 32'h0, "empty log");
    expect_read(ADDR_ECC_LOG_SYNDROME, 32'h0, "syndrome of an empty read");

    // Drain five records with reads in every cycle, then find the log empty
    for (int k = 0; k < 5; k++) begin
      records.push_back(random_record());
      stage_log.push_back(records[k]);
    end
    repeat (4) @(negedge clk);
    stream_reads(ADDR_ECC_LOG, 7, data);
    for (int k = 0; k < 7; k++) begin
      value = (k < 5) ? log_word(records[k]) : 32'h0;
      if (data[k] !== value) begin
        $display("error: streamed log read %0d gave %h, want %h", k, data[k], value);
        errors++;
      end
    end

    // Read each record with its syndrome, and check a write pops nothing
    records.delete();
    for (int k = 0; k < 3; k++) begin
      records.push_back(random_record());
      stage_log.push_back(records[k]);
    end
    write(ADDR_ECC_LOG, 32'hFFFF_FFFF);
    write(ADDR_ECC_LOG_SYNDROME, 32'hFFFF_FFFF);
    for (int k = 0; k < 3; k++) begin
      expect_read(ADDR_ECC_LOG, log_word(records[k]), "log record");
      expect_read(ADDR_ECC_LOG_SYNDROME, 32'(records[k].syndrome), "log syndrome");
      expect_read(ADDR_ECC_LOG_SYNDROME, 32'(records[k].syndrome), "log syndrome read again");
    end
    expect_read(ADDR_ECC_LOG, 32'h0, "log after three reads");
    expect_read(ADDR_ECC_LOG_SYNDROME, 32'h0, "syndrome after an empty read");
    $display("tb_clm_regs: error log order, empty answer and syndrome checked");

    // Log records at random times while the host reads at random
    records.delete();
    random_response_ready = 1'b1;
    fork
      begin
        for (int k = 0; k < 60; k++) begin
          repeat ($urandom_range(12)) @(negedge clk);
          records.push_back(random_record());
          stage_log.push_back(records[k]);
          produced++;
        end
      end
      begin
        while (consumed < 60 && empties < 2000) begin
          if ($urandom_range(3) == 0) begin
            stream_reads(ADDR_ECC_LOG, 1 + $urandom_range(3), data);
          end else begin
            data.delete();
            read(ADDR_ECC_LOG, value);
            data.push_back(value);
          end
          foreach (data[k]) begin
            if (!data[k][31]) begin
              empties++;
            end else if (consumed >= produced || data[k] !== log_word(records[consumed])) begin
              $display("error: random log read gave %h as record %0d of %0d", data[k], consumed,
                       produced);
              errors++;
              consumed++;
            end else begin
              consumed++;
            end
          end
        end
      end
    join
    random_response_ready = 1'b0;
    if (consumed != 60) begin
      $display("error: %0d of 60 records read", consumed);
      errors++;
    end
    expect_read(ADDR_ECC_LOG, 32'h0, "log after the random run");
    $display("tb_clm_regs: %0d records logged and read at random, %0d empty reads", consumed,
             empties);

    // Pass the staging counts through
    corrected_count = 16'h1234;
    uncorrectable_count = 16'hFFFF;
    lost_count = 16'h0042;
    expect_read(ADDR_ECC_COUNTS, 32'hFFFF_1234, "ECC counts");
    expect_read(ADDR_ECC_LOST, 32'h0000_0042, "ECC lost count");
    write(ADDR_ECC_COUNTS, 32'h0);
    expect_read(ADDR_ECC_COUNTS, 32'hFFFF_1234, "ECC counts after a write");
    corrected_count = '0;
    uncorrectable_count = '0;
    lost_count = '0;
    $display("tb_clm_regs: staging counts checked");
  endtask

  task automatic test_back_to_back();
    logic [31:0] values[16];
    logic [31:0] data;
    logic [31:0] old_value;
    int unsigned responses = 0;
    random_response_ready = 1'b1;

    // Stream writes without waiting for each response
    for (int k = 0; k < 16; k++) values[k] = $urandom;
    fork
      begin
        for (int k = 0; k < 16; k++) begin
          fork
            send_aw(ADDR_TBL_DATA0 + 16'(4 * (k % 4)));
            send_w(values[k], 4'hF);
          join
        end
      end
      begin
        while (responses < 16) begin
          @(posedge clk);
          if (b_valid && b_ready) begin
            responses++;
            if (b_resp != AXI_RESP_OKAY) errors++;
          end
        end
      end
    join
    for (int k = 0; k < 4; k++)
      expect_read(ADDR_TBL_DATA0 + 16'(4 * k), values[12+k], "back-to-back write");

    // Stream reads
    for (int k = 0; k < 32; k++)
      expect_read(ADDR_TBL_DATA0 + 16'(4 * (k % 4)), values[12+k%4], "back-to-back read");

    // Read and write one register in the same cycle, the read sees the old value
    write(16'h0134, 32'h1111);
    fork
      write(16'h0134, 32'h2222);
      read(16'h0134, old_value);
    join
    if (old_value != 32'h1111) begin
      $display("error: simultaneous read returned %h", old_value);
      errors++;
    end
    expect_read(16'h0134, 32'h2222, "after simultaneous access");

    // Send the data ahead of the address
    fork
      send_w(32'h77, 4'hF);
      begin
        repeat (3) @(negedge clk);
        send_aw(16'h0138);
      end
    join
    begin
      axi_resp_e resp;
      take_b(resp);
    end
    expect_read(16'h0138, 32'h77, "data ahead of address");
    random_response_ready = 1'b0;
    $display("tb_clm_regs: back-to-back and simultaneous accesses checked");
  endtask

  task automatic test_reset_in_traffic();
    logic [31:0] status;

    // Reset while a table write waits, a log record is held and registers hold new values
    write(16'h0114, 32'hFF);
    write(ADDR_ECC_SCRUB, 32'h7);
    repeat (2) stage_log.push_back(random_record());
    units_stalled = 1'b1;
    write(ADDR_TBL_TABLE, 0);
    write(ADDR_TBL_INDEX, 1);
    write(ADDR_TBL_CMD, 32'h1);
    @(negedge clk);
    aw_valid = 1'b1;
    aw.addr = 16'h0120;
    ar_valid = 1'b1;
    ar.addr = 16'h0000;
    rst_n = 1'b0;
    #1;
    if (wr_valid != '0 || rd_valid != '0 || b_valid || r_valid || log_ready || inject_valid) begin
      $display("error: outputs active in reset");
      errors++;
    end
    repeat (3) @(negedge clk);
    aw_valid = 1'b0;
    units_stalled = 1'b0;
    ar_valid = 1'b0;
    rst_n = 1'b1;
    stage_log.push_back(random_record());
    #1;
    if (log_ready) begin
      $display("error: log record taken in the first cycle after reset");
      errors++;
    end
    stage_log.delete();
    check_reset_values("after a reset in traffic");
    if (scrub_interval != 16'd256) begin
      $display("error: scrub interval %0d after reset", scrub_interval);
      errors++;
    end
    expect_read(ADDR_TBL_STATUS, 32'h0, "table status after reset");
    $display("tb_clm_regs: reset in mid-traffic checked");
  endtask

  // Run every test
  initial begin
    load_regs();
    #1 rst_n = 1'b0;
    test_first_cycle();
    test_every_register();
    test_unmapped();
    test_tsf();
    test_rings();
    test_tables();
    test_interrupts();
    test_counters();
    test_response_counters();
    test_station_counters();
    test_counter_worst_load();
    test_session_rewrite();
    test_session_hold();
    test_flat_counters();
    test_ecc();
    test_back_to_back();
    test_reset_in_traffic();
    if (errors != 0) begin
      $display("FAIL tb_clm_regs (%s build): %0d errors", BUILD_NAME, errors);
      $fatal(1);
    end
    $display("tb_clm_regs: %0d cycles run", cycle);
    $display("PASS tb_clm_regs (%s build)", BUILD_NAME);
    $finish;
  end

endmodule
