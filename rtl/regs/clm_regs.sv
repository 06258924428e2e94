// Register block

module clm_regs
  import clm_pkg::*;
  import clm_regs_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input  logic      host_reg_aw_valid,
    input  axil_ax_t  host_reg_aw,
    output logic      reg_host_aw_ready,
    input  logic      host_reg_w_valid,
    input  axil_w_t   host_reg_w,
    output logic      reg_host_w_ready,
    output logic      reg_host_b_valid,
    output axi_resp_e reg_host_b_resp,
    input  logic      host_reg_b_ready,
    input  logic      host_reg_ar_valid,
    input  axil_ax_t  host_reg_ar,
    output logic      reg_host_ar_ready,
    output logic      reg_host_r_valid,
    output axil_r_t   reg_host_r,
    input  logic      host_reg_r_ready,

    // Configuration
    output cfg_t reg_all_cfg,

    // Table writes
    output logic    reg_agg_tbl_wr_valid,
    output tbl_wr_t reg_agg_tbl_wr,
    input  logic    agg_reg_tbl_wr_ready,
    output logic    reg_dag_tbl_wr_valid,
    output tbl_wr_t reg_dag_tbl_wr,
    input  logic    dag_reg_tbl_wr_ready,
    output logic    reg_tba_tbl_wr_valid,
    output tbl_wr_t reg_tba_tbl_wr,
    input  logic    tba_reg_tbl_wr_ready,
    output logic    reg_ror_tbl_wr_valid,
    output tbl_wr_t reg_ror_tbl_wr,
    input  logic    ror_reg_tbl_wr_ready,
    output logic    reg_dma_tbl_wr_valid,
    output tbl_wr_t reg_dma_tbl_wr,
    input  logic    dma_reg_tbl_wr_ready,
    output logic    reg_cry_tbl_wr_valid,
    output tbl_wr_t reg_cry_tbl_wr,
    input  logic    cry_reg_tbl_wr_ready,
    output sess_hold_t reg_agg_sess_hold,

    // Table reads
    output logic                   reg_agg_tbl_rd_valid,
    output logic [TBL_INDEX_W-1:0] reg_agg_tbl_rd_index,
    input  logic                   agg_reg_tbl_rd_ready,
    input  logic                   agg_reg_tbl_rd_valid,
    input  logic [ TBL_DATA_W-1:0] agg_reg_tbl_rd_data,
    output logic                   reg_tba_tbl_rd_valid,
    output logic [TBL_INDEX_W-1:0] reg_tba_tbl_rd_index,
    input  logic                   tba_reg_tbl_rd_ready,
    input  logic                   tba_reg_tbl_rd_valid,
    input  logic [ TBL_DATA_W-1:0] tba_reg_tbl_rd_data,
    output logic                   reg_ror_tbl_rd_valid,
    output logic [TBL_INDEX_W-1:0] reg_ror_tbl_rd_index,
    input  logic                   ror_reg_tbl_rd_ready,
    input  logic                   ror_reg_tbl_rd_valid,
    input  logic [ TBL_DATA_W-1:0] ror_reg_tbl_rd_data,
    output logic                   reg_dma_tbl_rd_valid,
    output logic [TBL_INDEX_W-1:0] reg_dma_tbl_rd_index,
    input  logic                   dma_reg_tbl_rd_ready,
    input  logic                   dma_reg_tbl_rd_valid,
    input  logic [ TBL_DATA_W-1:0] dma_reg_tbl_rd_data,
    output logic                   reg_cry_tbl_rd_valid,
    output logic [TBL_INDEX_W-1:0] reg_cry_tbl_rd_index,
    input  logic                   cry_reg_tbl_rd_ready,
    input  logic                   cry_reg_tbl_rd_valid,
    input  logic [ TBL_DATA_W-1:0] cry_reg_tbl_rd_data,

    // TSF
    output logic        reg_ca_tsf_wr_valid,
    output logic [63:0] reg_ca_tsf_wr,
    input  logic [63:0] ca_all_tsf,

    // Doorbells
    output logic                    reg_dma_doorbell_valid,
    output logic [      RING_W-1:0] reg_dma_doorbell_ring,
    output logic [RING_INDEX_W-1:0] reg_dma_doorbell_index,

    // Events
    input logic [    DMA_EV_W-1:0] dma_reg_event,
    input logic [      RING_W-1:0] dma_reg_err_ring,
    input logic [    DAG_EV_W-1:0] dag_reg_event,
    input logic [TBA_REG_EV_W-1:0] tba_reg_event,
    input logic [CRY_REG_EV_W-1:0] cry_reg_event,
    input logic [STG_REG_EV_W-1:0] stg_reg_event,
    input logic [    RSP_EV_W-1:0] rsp_reg_event,

    // Counter events
    input  logic           tba_reg_cnt_tx_valid,
    input  cnt_tx_event_t  tba_reg_cnt_tx,
    input  logic           dma_reg_cnt_rx_valid,
    input  cnt_rx_event_t  dma_reg_cnt_rx,
    output logic           reg_dma_cnt_rx_ready,
    input  cnt_ac_event_t  ca_reg_cnt_ac,
    input  cnt_err_event_t top_reg_cnt_err,

    // Staging ECC
    output logic         [15:0] reg_stg_scrub_interval,
    output logic                reg_stg_inject_valid,
    output logic                reg_stg_inject_rx,
    output logic                reg_stg_inject_double,
    input  logic                stg_reg_log_valid,
    output logic                reg_stg_log_ready,
    input  stg_err_log_t        stg_reg_log,
    input  logic         [15:0] stg_reg_corrected_count,
    input  logic         [15:0] stg_reg_uncorrectable_count,
    input  logic         [15:0] stg_reg_lost_count,

    // Interrupt
    output logic mac_host_irq
);

  localparam int unsigned STATIONS = build_stations(SMALL_BUILD);
  localparam int unsigned SESSIONS = build_sessions(SMALL_BUILD);
  localparam int unsigned STREAMS = build_streams(SMALL_BUILD);
  localparam logic [31:0] BUILD_VALUE = {
    16'(SESSIONS), 8'(STATIONS), 2'b00, build_has_160(SMALL_BUILD), SMALL_BUILD, 4'(STREAMS)
  };
  localparam int unsigned COUNTERS = 12;
  localparam int unsigned COUNTER_W = 32;

  typedef struct packed {
    logic                   known;
    logic                   station_space;
    logic [STA_W-1:0]       station;
    logic [CNT_INDEX_W-1:0] index;
  } count_sel_t;

  // Decode an event counter address
  function automatic count_sel_t count_decode(input logic [REG_ADDR_W-1:0] addr);
    count_sel_t sel;
    logic [REG_ADDR_W-1:0] offset;
    sel = '0;
    if ((addr >= ADDR_CNT_STA_BASE)
        && (addr < ADDR_CNT_STA_BASE + REG_ADDR_W'(CNT_STA_STRIDE * STATIONS))) begin
      offset = addr - ADDR_CNT_STA_BASE;
      sel.known = (addr[1:0] == 2'b00) && (32'(offset[4:2]) < CNT_STA_COUNTERS);
      sel.station_space = 1'b1;
      sel.station = STA_W'(offset >> 5);
      sel.index = CNT_INDEX_W'(offset[4:2]);
    end else if ((addr >= ADDR_CNT_AC_BASE)
        && (addr < ADDR_CNT_AC_BASE + REG_ADDR_W'(4 * AC_NUM * CNT_AC_KINDS))) begin
      offset = addr - ADDR_CNT_AC_BASE;
      sel.known = (addr[1:0] == 2'b00);
      sel.index = CNT_INDEX_W'(CNT_FLAT_AC_FIRST) + CNT_INDEX_W'(offset >> 2);
    end else begin
      sel.known = 1'b1;
      case (addr)
        ADDR_CNT_ECC_UNCORR: sel.index = CNT_INDEX_W'(0);
        ADDR_CNT_REPLAY: sel.index = CNT_INDEX_W'(1);
        ADDR_CNT_MIC_FAIL: sel.index = CNT_INDEX_W'(2);
        ADDR_CNT_DMA_ERR: sel.index = CNT_INDEX_W'(3);
        default: sel.known = 1'b0;
      endcase
    end
    return sel;
  endfunction

  // -------------------------------------------------------------------
  // Port opening
  // -------------------------------------------------------------------

  logic open_q;
  logic count_ready;

  // Open the port one cycle after reset, once the counters are cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= count_ready;
    end
  end

  // -------------------------------------------------------------------
  // Write channel
  // -------------------------------------------------------------------

  logic                       aw_held_q;
  logic      [REG_ADDR_W-1:0] aw_addr_q;
  logic                       w_held_q;
  logic      [          31:0] w_data_q;
  logic      [           3:0] w_strb_q;
  logic                       b_valid_q;
  axi_resp_e                  b_resp_q;
  logic                       write_fire;
  logic                       ring_read_pending_q;
  logic                       count_clear_busy;

  assign reg_host_aw_ready = open_q && !aw_held_q;
  assign reg_host_w_ready = open_q && !w_held_q;

  // Apply a write once address and data are both held and B is free.
  // Writes wait behind a ring index read, which owns the table engine, and
  // behind a station counter clear that the counter pipeline has not taken.
  assign write_fire = aw_held_q && w_held_q && (!b_valid_q || host_reg_b_ready)
      && !ring_read_pending_q && !count_clear_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      if (host_reg_aw_valid && reg_host_aw_ready) begin
        aw_held_q <= 1'b1;
      end else if (write_fire) begin
        aw_held_q <= 1'b0;
      end
      if (host_reg_w_valid && reg_host_w_ready) begin
        w_held_q <= 1'b1;
      end else if (write_fire) begin
        w_held_q <= 1'b0;
      end
      if (write_fire) begin
        b_valid_q <= 1'b1;
      end else if (host_reg_b_ready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_reg_aw_valid && reg_host_aw_ready) begin
      aw_addr_q <= host_reg_aw.addr;
    end
    if (host_reg_w_valid && reg_host_w_ready) begin
      w_data_q <= host_reg_w.data;
      w_strb_q <= host_reg_w.strb;
    end
  end

  assign reg_host_b_valid = b_valid_q;
  assign reg_host_b_resp  = b_resp_q;

  // Note a table write command in the cycle its address and data are both taken
  logic                  aw_take;
  logic                  w_take;
  logic [REG_ADDR_W-1:0] take_addr;
  logic [           1:0] take_command;
  logic [           3:0] take_strb;
  logic                  cmd_take;

  assign aw_take = host_reg_aw_valid && reg_host_aw_ready;
  assign w_take = host_reg_w_valid && reg_host_w_ready;
  assign take_addr = aw_take ? host_reg_aw.addr : aw_addr_q;
  assign take_command = w_take ? host_reg_w.data[1:0] : w_data_q[1:0];
  assign take_strb = w_take ? host_reg_w.strb : w_strb_q;
  assign cmd_take = (aw_take || w_take) && (aw_take || aw_held_q) && (w_take || w_held_q) &&
      (take_addr == ADDR_TBL_CMD) && (take_strb == 4'hF) && (take_command == 2'b01);

  // -------------------------------------------------------------------
  // Write decode
  // -------------------------------------------------------------------

  logic                    write_ring_space;
  logic       [RING_W-1:0] write_ring;
  logic                    write_ring_host;
  logic                    write_known;
  logic                    write_full;
  logic                    write_apply;
  count_sel_t              write_count_sel;

  assign write_ring_space = (aw_addr_q >= ADDR_RING_BASE) && (aw_addr_q[1:0] == 2'b00)
      && ((aw_addr_q - ADDR_RING_BASE) < REG_ADDR_W'(RING_STRIDE * 512));
  assign write_ring = RING_W'((aw_addr_q - ADDR_RING_BASE) >> 3);
  assign write_ring_host = (aw_addr_q[2] == 1'b0);
  assign write_count_sel = count_decode(aw_addr_q);

  always_comb begin
    case (aw_addr_q)
      ADDR_ID, ADDR_VERSION, ADDR_BUILD, ADDR_OWN_ADDR_LO, ADDR_OWN_ADDR_HI, ADDR_BSSID_LO,
          ADDR_BSSID_HI, ADDR_CTRL, ADDR_BASIC_RATES, ADDR_RTS_THRESHOLD, ADDR_RETRY_LIMIT,
          ADDR_MAX_MPDUS, ADDR_ACK_TIMEOUT, ADDR_BA_TIMEOUT, ADDR_BAR_TIMEOUT, ADDR_EIFS,
          ADDR_RX_BUF_SIZE, ADDR_DRR_QUANTUM, ADDR_EDCA_BK, ADDR_EDCA_BE, ADDR_EDCA_VI, ADDR_EDCA_VO,
          ADDR_RING_LIFETIME_BK, ADDR_RING_LIFETIME_BE, ADDR_RING_LIFETIME_VI,
          ADDR_RING_LIFETIME_VO, ADDR_ECC_SCRUB, ADDR_ECC_INJECT, ADDR_TSF_LO, ADDR_TSF_HI, ADDR_TBL_TABLE, ADDR_TBL_INDEX,
          ADDR_TBL_CMD, ADDR_TBL_STATUS, ADDR_TBL_DATA0, ADDR_TBL_DATA1, ADDR_TBL_DATA2,
          ADDR_TBL_DATA3, ADDR_IRQ_STATUS, ADDR_IRQ_MASK, ADDR_IRQ_RAW, ADDR_IRQ_ERR_RING,
          ADDR_IRQ_COAL_TX, ADDR_IRQ_COAL_RX, ADDR_ECC_LOG, ADDR_ECC_LOG_SYNDROME,
          ADDR_CNT_BAD_FCS, ADDR_CNT_BAD_DELIM, ADDR_CNT_PHY_ERR, ADDR_CNT_NO_BUFFER,
          ADDR_CNT_DUPLICATE, ADDR_CNT_RETRY, ADDR_CNT_DROP, ADDR_CNT_ACK_SENT, ADDR_CNT_CTS_SENT,
          ADDR_CNT_BA_SENT, ADDR_CNT_CTS_NAV, ADDR_CNT_LATE_START, ADDR_ECC_COUNTS, ADDR_ECC_LOST:
      write_known = 1'b1;
      default: write_known = (write_ring_space && ring_exists(write_ring, SESSIONS)) || write_count_sel.known;
    endcase
  end

  assign write_full  = (w_strb_q == 4'hF);
  assign write_apply = write_fire && write_known && write_full;

  always_ff @(posedge clk) begin
    if (write_fire) begin
      b_resp_q <= (write_known && write_full) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end
  end

  // -------------------------------------------------------------------
  // Configuration
  // -------------------------------------------------------------------

  cfg_t cfg;

  clm_regs_cfg u_cfg (
      .clk(clk),
      .rst_n(rst_n),
      .top_cfg_write_valid(write_apply),
      .top_cfg_write_addr(aw_addr_q),
      .top_cfg_write_data(w_data_q),
      .reg_all_cfg(cfg)
  );

  assign reg_all_cfg = cfg;

  // -------------------------------------------------------------------
  // TSF and doorbells
  // -------------------------------------------------------------------

  logic [31:0] tsf_low_hold_q;
  logic [31:0] tsf_high_capture_q;
  logic        read_take;
  logic        read_tsf_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsf_low_hold_q <= '0;
      tsf_high_capture_q <= '0;
      reg_ca_tsf_wr_valid <= 1'b0;
      reg_dma_doorbell_valid <= 1'b0;
    end else begin
      reg_ca_tsf_wr_valid <= write_apply && (aw_addr_q == ADDR_TSF_HI);
      reg_dma_doorbell_valid <= write_apply && write_ring_space && write_ring_host;
      if (write_apply && (aw_addr_q == ADDR_TSF_LO)) begin
        tsf_low_hold_q <= w_data_q;
      end
      if (read_take && read_tsf_low) begin
        tsf_high_capture_q <= ca_all_tsf[63:32];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_apply) begin
      reg_ca_tsf_wr <= {w_data_q, tsf_low_hold_q};
      reg_dma_doorbell_ring <= write_ring;
      reg_dma_doorbell_index <= w_data_q[RING_INDEX_W-1:0];
    end
  end

  // -------------------------------------------------------------------
  // Table window
  // -------------------------------------------------------------------

  logic [            2:0] tbl_table;
  logic [TBL_INDEX_W-1:0] tbl_index;
  logic [ TBL_DATA_W-1:0] tbl_data;
  logic [            2:0] tbl_status;
  logic                   sess_wr_valid;
  logic [$clog2(SESSIONS)-1:0] sess_wr_index;
  logic [      STA_W-1:0] sess_wr_station;
  logic                   ring_read_done;
  logic [           15:0] ring_host_index;
  logic [           15:0] ring_hw_index;
  logic [     RING_W-1:0] ring_read_ring_q;
  logic                   ring_read_host_q;

  clm_regs_window #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .top_window_write_valid(write_apply),
      .top_window_write_addr(aw_addr_q),
      .top_window_write_data(w_data_q),
      .top_window_cmd_take(cmd_take),
      .top_window_ring_read_valid(ring_read_pending_q),
      .top_window_ring_read_ring(ring_read_ring_q),
      .window_top_ring_read_done(ring_read_done),
      .window_top_ring_host_index(ring_host_index),
      .window_top_ring_hw_index(ring_hw_index),
      .window_top_table(tbl_table),
      .window_top_index(tbl_index),
      .window_top_data(tbl_data),
      .window_top_status(tbl_status),
      .window_top_sess_wr_valid(sess_wr_valid),
      .window_top_sess_wr_index(sess_wr_index),
      .window_top_sess_wr_station(sess_wr_station),
      .window_top_sess_hold(reg_agg_sess_hold),
      .reg_agg_tbl_wr_valid(reg_agg_tbl_wr_valid),
      .reg_agg_tbl_wr(reg_agg_tbl_wr),
      .agg_reg_tbl_wr_ready(agg_reg_tbl_wr_ready),
      .reg_dag_tbl_wr_valid(reg_dag_tbl_wr_valid),
      .reg_dag_tbl_wr(reg_dag_tbl_wr),
      .dag_reg_tbl_wr_ready(dag_reg_tbl_wr_ready),
      .reg_tba_tbl_wr_valid(reg_tba_tbl_wr_valid),
      .reg_tba_tbl_wr(reg_tba_tbl_wr),
      .tba_reg_tbl_wr_ready(tba_reg_tbl_wr_ready),
      .reg_ror_tbl_wr_valid(reg_ror_tbl_wr_valid),
      .reg_ror_tbl_wr(reg_ror_tbl_wr),
      .ror_reg_tbl_wr_ready(ror_reg_tbl_wr_ready),
      .reg_dma_tbl_wr_valid(reg_dma_tbl_wr_valid),
      .reg_dma_tbl_wr(reg_dma_tbl_wr),
      .dma_reg_tbl_wr_ready(dma_reg_tbl_wr_ready),
      .reg_cry_tbl_wr_valid(reg_cry_tbl_wr_valid),
      .reg_cry_tbl_wr(reg_cry_tbl_wr),
      .cry_reg_tbl_wr_ready(cry_reg_tbl_wr_ready),
      .reg_agg_tbl_rd_valid(reg_agg_tbl_rd_valid),
      .reg_agg_tbl_rd_index(reg_agg_tbl_rd_index),
      .agg_reg_tbl_rd_ready(agg_reg_tbl_rd_ready),
      .agg_reg_tbl_rd_valid(agg_reg_tbl_rd_valid),
      .agg_reg_tbl_rd_data(agg_reg_tbl_rd_data),
      .reg_tba_tbl_rd_valid(reg_tba_tbl_rd_valid),
      .reg_tba_tbl_rd_index(reg_tba_tbl_rd_index),
      .tba_reg_tbl_rd_ready(tba_reg_tbl_rd_ready),
      .tba_reg_tbl_rd_valid(tba_reg_tbl_rd_valid),
      .tba_reg_tbl_rd_data(tba_reg_tbl_rd_data),
      .reg_ror_tbl_rd_valid(reg_ror_tbl_rd_valid),
      .reg_ror_tbl_rd_index(reg_ror_tbl_rd_index),
      .ror_reg_tbl_rd_ready(ror_reg_tbl_rd_ready),
      .ror_reg_tbl_rd_valid(ror_reg_tbl_rd_valid),
      .ror_reg_tbl_rd_data(ror_reg_tbl_rd_data),
      .reg_dma_tbl_rd_valid(reg_dma_tbl_rd_valid),
      .reg_dma_tbl_rd_index(reg_dma_tbl_rd_index),
      .dma_reg_tbl_rd_ready(dma_reg_tbl_rd_ready),
      .dma_reg_tbl_rd_valid(dma_reg_tbl_rd_valid),
      .dma_reg_tbl_rd_data(dma_reg_tbl_rd_data),
      .reg_cry_tbl_rd_valid(reg_cry_tbl_rd_valid),
      .reg_cry_tbl_rd_index(reg_cry_tbl_rd_index),
      .cry_reg_tbl_rd_ready(cry_reg_tbl_rd_ready),
      .cry_reg_tbl_rd_valid(cry_reg_tbl_rd_valid),
      .cry_reg_tbl_rd_data(cry_reg_tbl_rd_data)
  );

  // -------------------------------------------------------------------
  // Interrupts
  // -------------------------------------------------------------------

  logic      [ IRQ_W-1:0] irq_raw;
  logic      [ IRQ_W-1:0] irq_mask;
  logic      [RING_W-1:0] err_ring;
  logic                   err_seen;
  coalesce_t              coal_tx;
  coalesce_t              coal_rx;

  clm_regs_irq u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .top_irq_write_valid(write_apply),
      .top_irq_write_addr(aw_addr_q),
      .top_irq_write_bits(w_data_q[IRQ_W-1:0]),
      .top_irq_write_coal(coalesce_t'({w_data_q[7:0], w_data_q[31:16]})),
      .dma_reg_event(dma_reg_event),
      .dma_reg_err_ring(dma_reg_err_ring),
      .cry_reg_event(cry_reg_event),
      .stg_reg_event(stg_reg_event),
      .irq_top_raw(irq_raw),
      .irq_top_mask(irq_mask),
      .irq_top_err_ring(err_ring),
      .irq_top_err_seen(err_seen),
      .irq_top_coal_tx(coal_tx),
      .irq_top_coal_rx(coal_rx),
      .mac_host_irq(mac_host_irq)
  );

  // -------------------------------------------------------------------
  // Staging ECC
  // -------------------------------------------------------------------

  logic [15:0] ecc_scrub_interval;
  logic [31:0] ecc_log_word;
  logic [31:0] ecc_syndrome_word;
  logic        ecc_log_refill;
  logic        ecc_log_read;

  clm_regs_ecc #(
      .RESET_SCRUB_INTERVAL(RESET_ECC_SCRUB[15:0])
  ) u_ecc (
      .clk(clk),
      .rst_n(rst_n),
      .top_ecc_open(open_q),
      .top_ecc_scrub_write(write_apply && (aw_addr_q == ADDR_ECC_SCRUB)),
      .top_ecc_inject_write(write_apply && (aw_addr_q == ADDR_ECC_INJECT)),
      .top_ecc_write_data(w_data_q),
      .top_ecc_log_read(ecc_log_read),
      .ecc_top_scrub_interval(ecc_scrub_interval),
      .ecc_top_log_word(ecc_log_word),
      .ecc_top_syndrome_word(ecc_syndrome_word),
      .ecc_top_log_refill(ecc_log_refill),
      .reg_stg_scrub_interval(reg_stg_scrub_interval),
      .reg_stg_inject_valid(reg_stg_inject_valid),
      .reg_stg_inject_rx(reg_stg_inject_rx),
      .reg_stg_inject_double(reg_stg_inject_double),
      .stg_reg_log_valid(stg_reg_log_valid),
      .reg_stg_log_ready(reg_stg_log_ready),
      .stg_reg_log(stg_reg_log)
  );

  // -------------------------------------------------------------------
  // Counters
  // -------------------------------------------------------------------

  logic [COUNTERS-1:0] count_event;
  logic [COUNTERS-1:0] count_clear;
  logic [COUNTER_W-1:0] counter_q[COUNTERS];

  assign count_event = {
    ca_reg_cnt_ac.late_start,
    rsp_reg_event[RSP_EV_CTS_NAV],
    rsp_reg_event[RSP_EV_BA],
    rsp_reg_event[RSP_EV_CTS],
    rsp_reg_event[RSP_EV_ACK],
    tba_reg_event[TBA_REG_EV_DROP],
    tba_reg_event[TBA_REG_EV_RETRY],
    dag_reg_event[DAG_EV_DUPLICATE],
    dag_reg_event[DAG_EV_NO_SPACE],
    top_reg_cnt_err.phy_error,
    top_reg_cnt_err.bad_delim,
    top_reg_cnt_err.bad_fcs
  };

  // Count an event after a clear in the same cycle
  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    assign count_clear[i] = write_apply && (aw_addr_q == ADDR_CNT_BAD_FCS + REG_ADDR_W'(4 * i));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[i] <= '0;
      end else if (count_clear[i] || count_event[i]) begin
        counter_q[i] <= (count_clear[i] ? '0 : counter_q[i]) + COUNTER_W'(count_event[i]);
      end
    end
  end

  // Per-station, per-category and error counters
  logic              count_read_done;
  logic       [31:0] count_read_data;
  logic              count_read_pending_q;
  count_sel_t        read_count_sel;
  logic              count_read_start;
  logic              count_clear_start;

  assign count_read_start  = read_take && read_count_sel.known;
  assign count_clear_start = write_apply && write_count_sel.known;

  clm_regs_count #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .tba_reg_cnt_tx_valid(tba_reg_cnt_tx_valid),
      .tba_reg_cnt_tx(tba_reg_cnt_tx),
      .dma_reg_cnt_rx_valid(dma_reg_cnt_rx_valid),
      .dma_reg_cnt_rx(dma_reg_cnt_rx),
      .count_dma_rx_ready(reg_dma_cnt_rx_ready),
      .ca_reg_cnt_ac(ca_reg_cnt_ac),
      .top_count_ecc_uncorr(top_reg_cnt_err.ecc_uncorr),
      .top_count_replay(top_reg_cnt_err.replay),
      .top_count_mic_fail({top_reg_cnt_err.mic_short, top_reg_cnt_err.mic_fail}),
      .top_count_dma_error(top_reg_cnt_err.dma_error),
      .top_count_sess_wr_valid(sess_wr_valid),
      .top_count_sess_wr_index(sess_wr_index),
      .top_count_sess_wr_station(sess_wr_station),
      .top_count_read_valid(count_read_start),
      .top_count_read_station_space(read_count_sel.station_space),
      .top_count_read_station(read_count_sel.station),
      .top_count_read_index(read_count_sel.index),
      .top_count_clear_valid(count_clear_start),
      .top_count_clear_station_space(write_count_sel.station_space),
      .top_count_clear_station(write_count_sel.station),
      .top_count_clear_index(write_count_sel.index),
      .count_top_read_done(count_read_done),
      .count_top_read_data(count_read_data),
      .count_top_clear_busy(count_clear_busy),
      .count_top_ready(count_ready)
  );

  // -------------------------------------------------------------------
  // Read channel
  // -------------------------------------------------------------------

  logic    [REG_ADDR_W-1:0] read_addr;
  logic                     read_ring_space;
  logic    [    RING_W-1:0] read_ring;
  logic                     read_known;
  logic    [          31:0] read_data;
  logic                     r_valid_q;
  axil_r_t                  r_q;

  assign reg_host_ar_ready = open_q && (!r_valid_q || host_reg_r_ready) && !ring_read_pending_q
      && !count_read_pending_q && !ecc_log_refill;
  assign read_take = host_reg_ar_valid && reg_host_ar_ready;
  assign read_addr = host_reg_ar.addr;
  assign read_tsf_low = (read_addr == ADDR_TSF_LO);
  assign ecc_log_read = read_take && (read_addr == ADDR_ECC_LOG);
  assign read_ring_space = (read_addr >= ADDR_RING_BASE) && (read_addr[1:0] == 2'b00)
      && ((read_addr - ADDR_RING_BASE) < REG_ADDR_W'(RING_STRIDE * 512));
  assign read_ring = RING_W'((read_addr - ADDR_RING_BASE) >> 3);
  assign read_count_sel = count_decode(read_addr);

  // Select the register read
  always_comb begin
    read_known = 1'b1;
    read_data  = '0;
    case (read_addr)
      ADDR_ID: read_data = ID_VALUE;
      ADDR_VERSION: read_data = VERSION_VALUE;
      ADDR_BUILD: read_data = BUILD_VALUE;
      ADDR_OWN_ADDR_LO: read_data = cfg.own_addr[31:0];
      ADDR_OWN_ADDR_HI: read_data = 32'(cfg.own_addr[47:32]);
      ADDR_BSSID_LO: read_data = cfg.bssid[31:0];
      ADDR_BSSID_HI: read_data = 32'(cfg.bssid[47:32]);
      ADDR_CTRL: read_data = 32'({cfg.accept_group, cfg.rx_enable, cfg.tx_enable});
      ADDR_BASIC_RATES: read_data = 32'(cfg.basic_rates);
      ADDR_RTS_THRESHOLD: read_data = 32'(cfg.rts_threshold);
      ADDR_RETRY_LIMIT: read_data = 32'({cfg.long_retry_limit, cfg.short_retry_limit});
      ADDR_MAX_MPDUS: read_data = 32'(cfg.max_mpdus);
      ADDR_ACK_TIMEOUT: read_data = 32'(cfg.ack_timeout_us);
      ADDR_BA_TIMEOUT: read_data = 32'(cfg.ba_timeout_us);
      ADDR_BAR_TIMEOUT: read_data = 32'(cfg.bar_timeout_us);
      ADDR_EIFS: read_data = 32'(cfg.eifs_us);
      ADDR_RX_BUF_SIZE: read_data = 32'(cfg.rx_buf_size);
      ADDR_DRR_QUANTUM: read_data = 32'(cfg.drr_quantum_us);
      ADDR_EDCA_BK: read_data = edca_to_word(cfg.edca[AC_BK]);
      ADDR_EDCA_BE: read_data = edca_to_word(cfg.edca[AC_BE]);
      ADDR_EDCA_VI: read_data = edca_to_word(cfg.edca[AC_VI]);
      ADDR_EDCA_VO: read_data = edca_to_word(cfg.edca[AC_VO]);
      ADDR_RING_LIFETIME_BK: read_data = 32'(cfg.ring_lifetime_us[AC_BK]);
      ADDR_RING_LIFETIME_BE: read_data = 32'(cfg.ring_lifetime_us[AC_BE]);
      ADDR_RING_LIFETIME_VI: read_data = 32'(cfg.ring_lifetime_us[AC_VI]);
      ADDR_RING_LIFETIME_VO: read_data = 32'(cfg.ring_lifetime_us[AC_VO]);
      ADDR_ECC_SCRUB: read_data = 32'(ecc_scrub_interval);
      ADDR_ECC_INJECT: read_data = '0;
      ADDR_TSF_LO: read_data = ca_all_tsf[31:0];
      ADDR_TSF_HI: read_data = tsf_high_capture_q;
      ADDR_TBL_TABLE: read_data = 32'(tbl_table);
      ADDR_TBL_INDEX: read_data = 32'(tbl_index);
      ADDR_TBL_CMD: read_data = '0;
      ADDR_TBL_STATUS: read_data = 32'(tbl_status);
      ADDR_TBL_DATA0: read_data = tbl_data[31:0];
      ADDR_TBL_DATA1: read_data = tbl_data[63:32];
      ADDR_TBL_DATA2: read_data = tbl_data[95:64];
      ADDR_TBL_DATA3: read_data = tbl_data[127:96];
      ADDR_IRQ_STATUS: read_data = 32'(irq_raw & irq_mask);
      ADDR_IRQ_MASK: read_data = 32'(irq_mask);
      ADDR_IRQ_RAW: read_data = 32'(irq_raw);
      ADDR_IRQ_ERR_RING: read_data = {err_seen, 22'd0, err_ring};
      ADDR_IRQ_COAL_TX: read_data = {coal_tx.timer_us, 8'd0, coal_tx.count};
      ADDR_IRQ_COAL_RX: read_data = {coal_rx.timer_us, 8'd0, coal_rx.count};
      ADDR_ECC_LOG: read_data = ecc_log_word;
      ADDR_ECC_LOG_SYNDROME: read_data = ecc_syndrome_word;
      ADDR_CNT_BAD_FCS: read_data = counter_q[0];
      ADDR_CNT_BAD_DELIM: read_data = counter_q[1];
      ADDR_CNT_PHY_ERR: read_data = counter_q[2];
      ADDR_CNT_NO_BUFFER: read_data = counter_q[3];
      ADDR_CNT_DUPLICATE: read_data = counter_q[4];
      ADDR_CNT_RETRY: read_data = counter_q[5];
      ADDR_CNT_DROP: read_data = counter_q[6];
      ADDR_CNT_ACK_SENT: read_data = counter_q[7];
      ADDR_CNT_CTS_SENT: read_data = counter_q[8];
      ADDR_CNT_BA_SENT: read_data = counter_q[9];
      ADDR_CNT_CTS_NAV: read_data = counter_q[10];
      ADDR_CNT_LATE_START: read_data = counter_q[11];
      ADDR_ECC_COUNTS: read_data = {stg_reg_uncorrectable_count, stg_reg_corrected_count};
      ADDR_ECC_LOST: read_data = 32'(stg_reg_lost_count);
      default: read_known = read_count_sel.known;
    endcase
  end

  // Answer directly, or fetch a ring index from the DMA first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      ring_read_pending_q <= 1'b0;
      count_read_pending_q <= 1'b0;
    end else begin
      if (read_take && read_ring_space && ring_exists(read_ring, SESSIONS)) begin
        ring_read_pending_q <= 1'b1;
        r_valid_q <= 1'b0;
      end else if (count_read_start) begin
        count_read_pending_q <= 1'b1;
        r_valid_q <= 1'b0;
      end else if (read_take) begin
        r_valid_q <= 1'b1;
      end else if (ring_read_pending_q && ring_read_done) begin
        ring_read_pending_q <= 1'b0;
        r_valid_q <= 1'b1;
      end else if (count_read_pending_q && count_read_done) begin
        count_read_pending_q <= 1'b0;
        r_valid_q <= 1'b1;
      end else if (host_reg_r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_take) begin
      r_q.data <= read_known ? read_data : '0;
      r_q.resp <= read_known ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      ring_read_ring_q <= read_ring;
      ring_read_host_q <= (read_addr[2] == 1'b0);
    end else if (ring_read_pending_q && ring_read_done) begin
      r_q.data <= 32'(ring_read_host_q ? ring_host_index : ring_hw_index);
      r_q.resp <= AXI_RESP_OKAY;
    end else if (count_read_pending_q && count_read_done) begin
      r_q.data <= count_read_data;
      r_q.resp <= AXI_RESP_OKAY;
    end
  end

  assign reg_host_r_valid = r_valid_q;
  assign reg_host_r = r_q;

endmodule
