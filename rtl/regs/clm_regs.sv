// Register block

module clm_regs
  import clm_pkg::*;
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
    input logic           tba_reg_cnt_tx_valid,
    input cnt_tx_event_t  tba_reg_cnt_tx,
    input logic           ror_reg_cnt_rx_valid,
    input cnt_rx_event_t  ror_reg_cnt_rx,
    input cnt_ac_event_t  ca_reg_cnt_ac,
    input cnt_err_event_t top_reg_cnt_err,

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

  // Register offsets
  localparam logic [REG_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] ADDR_VERSION = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] ADDR_BUILD = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] ADDR_OWN_ADDR_LO = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] ADDR_OWN_ADDR_HI = 16'h0104;
  localparam logic [REG_ADDR_W-1:0] ADDR_BSSID_LO = 16'h0108;
  localparam logic [REG_ADDR_W-1:0] ADDR_BSSID_HI = 16'h010C;
  localparam logic [REG_ADDR_W-1:0] ADDR_CTRL = 16'h0110;
  localparam logic [REG_ADDR_W-1:0] ADDR_BASIC_RATES = 16'h0114;
  localparam logic [REG_ADDR_W-1:0] ADDR_RTS_THRESHOLD = 16'h0118;
  localparam logic [REG_ADDR_W-1:0] ADDR_RETRY_LIMIT = 16'h011C;
  localparam logic [REG_ADDR_W-1:0] ADDR_MAX_MPDUS = 16'h0120;
  localparam logic [REG_ADDR_W-1:0] ADDR_ACK_TIMEOUT = 16'h0124;
  localparam logic [REG_ADDR_W-1:0] ADDR_BA_TIMEOUT = 16'h0128;
  localparam logic [REG_ADDR_W-1:0] ADDR_BAR_TIMEOUT = 16'h012C;
  localparam logic [REG_ADDR_W-1:0] ADDR_EIFS = 16'h0130;
  localparam logic [REG_ADDR_W-1:0] ADDR_RX_BUF_SIZE = 16'h0134;
  localparam logic [REG_ADDR_W-1:0] ADDR_DRR_QUANTUM = 16'h0138;
  localparam logic [REG_ADDR_W-1:0] ADDR_EDCA_BK = 16'h0140;
  localparam logic [REG_ADDR_W-1:0] ADDR_EDCA_BE = 16'h0144;
  localparam logic [REG_ADDR_W-1:0] ADDR_EDCA_VI = 16'h0148;
  localparam logic [REG_ADDR_W-1:0] ADDR_EDCA_VO = 16'h014C;
  localparam logic [REG_ADDR_W-1:0] ADDR_ECC_SCRUB = 16'h0150;
  localparam logic [REG_ADDR_W-1:0] ADDR_ECC_INJECT = 16'h0154;
  localparam logic [REG_ADDR_W-1:0] ADDR_TSF_LO = 16'h0200;
  localparam logic [REG_ADDR_W-1:0] ADDR_TSF_HI = 16'h0204;
  localparam logic [REG_ADDR_W-1:0] ADDR_TBL_TABLE = 16'h0300;
  localparam logic [REG_ADDR_W-1:0] ADDR_TBL_INDEX = 16'h0304;
  localparam logic [REG_ADDR_W-1:0] ADDR_TBL_CMD = 16'h0308;
  localparam logic [REG_ADDR_W-1:0] ADDR_TBL_STATUS = 16'h030C;
  localparam logic [REG_ADDR_W-1:0] ADDR_TBL_DATA0 = 16'h0310;
  localparam logic [REG_ADDR_W-1:0] ADDR_TBL_DATA1 = 16'h0314;
  localparam logic [REG_ADDR_W-1:0] ADDR_TBL_DATA2 = 16'h0318;
  localparam logic [REG_ADDR_W-1:0] ADDR_TBL_DATA3 = 16'h031C;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0400;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_MASK = 16'h0404;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_RAW = 16'h0408;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_ERR_RING = 16'h040C;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_COAL_TX = 16'h0410;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_COAL_RX = 16'h0414;
  localparam logic [REG_ADDR_W-1:0] ADDR_ECC_LOG = 16'h0418;
  localparam logic [REG_ADDR_W-1:0] ADDR_ECC_LOG_SYNDROME = 16'h041C;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_BAD_FCS = 16'h0500;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_BAD_DELIM = 16'h0504;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_PHY_ERR = 16'h0508;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_NO_BUFFER = 16'h050C;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_DUPLICATE = 16'h0510;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_RETRY = 16'h0514;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_DROP = 16'h0518;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_ACK_SENT = 16'h051C;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_CTS_SENT = 16'h0520;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_BA_SENT = 16'h0524;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_CTS_NAV = 16'h0528;
  localparam logic [REG_ADDR_W-1:0] ADDR_ECC_COUNTS = 16'h0540;
  localparam logic [REG_ADDR_W-1:0] ADDR_ECC_LOST = 16'h0544;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_ECC_UNCORR = 16'h0548;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_REPLAY = 16'h054C;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_MIC_FAIL = 16'h0550;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_DMA_ERR = 16'h0554;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_AC_BASE = 16'h0600;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_STA_BASE = 16'h2000;
  localparam logic [REG_ADDR_W-1:0] ADDR_RING_BASE = 16'h1000;
  localparam int unsigned RING_STRIDE = 8;
  localparam int unsigned CNT_AC_KINDS = 5;
  localparam int unsigned CNT_STA_STRIDE = 32;
  localparam int unsigned CNT_STA_COUNTERS = 7;
  localparam int unsigned CNT_FLAT_AC_FIRST = 4;

  // Fixed values and reset values
  localparam logic [31:0] ID_VALUE = 32'h434C4D41;
  localparam logic [31:0] VERSION_VALUE = 32'h00010000;
  localparam logic [31:0] RESET_BASIC_RATES = 32'h00000015;
  localparam logic [31:0] RESET_RTS_THRESHOLD = 32'h0000FFFF;
  localparam logic [31:0] RESET_RETRY_LIMIT = 32'h00000407;
  localparam logic [31:0] RESET_MAX_MPDUS = 32'h00000040;
  localparam logic [31:0] RESET_ACK_TIMEOUT = 32'h0000002D;
  localparam logic [31:0] RESET_BA_TIMEOUT = 32'h0000002D;
  localparam logic [31:0] RESET_BAR_TIMEOUT = 32'h000003E8;
  localparam logic [31:0] RESET_EIFS = 32'h0000005E;
  localparam logic [31:0] RESET_RX_BUF_SIZE = 32'h00003000;
  localparam logic [31:0] RESET_DRR_QUANTUM = 32'h00000800;
  localparam logic [31:0] RESET_EDCA_BK = 32'h00000A47;
  localparam logic [31:0] RESET_EDCA_BE = 32'h00000A43;
  localparam logic [31:0] RESET_EDCA_VI = 32'h0BC00432;
  localparam logic [31:0] RESET_EDCA_VO = 32'h05E00322;
  localparam logic [31:0] RESET_IRQ_COAL_TX = 32'h00000001;
  localparam logic [31:0] RESET_IRQ_COAL_RX = 32'h00000001;
  localparam logic [31:0] RESET_ECC_SCRUB = 32'h00000100;

  localparam int unsigned STATIONS = build_stations(SMALL_BUILD);
  localparam int unsigned SESSIONS = build_sessions(SMALL_BUILD);
  localparam int unsigned KEY_SLOTS = 2 * STATIONS + 4;
  localparam int unsigned STREAMS = build_streams(SMALL_BUILD);
  localparam logic [31:0] BUILD_VALUE = {
    16'(SESSIONS), 8'(STATIONS), 2'b00, build_has_160(SMALL_BUILD), SMALL_BUILD, 4'(STREAMS)
  };
  localparam int unsigned IRQ_W = 6;
  localparam int unsigned IRQ_TX_CPL = 0;
  localparam int unsigned IRQ_RX_CPL = 1;
  localparam int unsigned IRQ_DESC_ERR = 2;
  localparam int unsigned IRQ_CPL_WR_ERR = 3;
  localparam int unsigned IRQ_MIC_FAIL = 4;
  localparam int unsigned IRQ_ECC_UNCORR = 5;
  localparam int unsigned COUNTERS = 11;
  localparam int unsigned COUNTER_W = 32;

  typedef struct packed {
    logic [7:0]  count;
    logic [15:0] timer_us;
  } coalesce_t;

  typedef struct packed {
    logic                   known;
    logic                   station_space;
    logic [STA_W-1:0]       station;
    logic [CNT_INDEX_W-1:0] index;
  } count_sel_t;

  // Convert EDCA parameters to and from their register
  function automatic edca_cfg_t edca_from_word(input logic [11:0] params, input logic [15:0] txop);
    edca_cfg_t edca;
    edca.aifsn = params[3:0];
    edca.cwmin_exp = params[7:4];
    edca.cwmax_exp = params[11:8];
    edca.txop_limit_us = txop;
    return edca;
  endfunction

  function automatic logic [31:0] edca_to_word(input edca_cfg_t edca);
    return {edca.txop_limit_us, 4'h0, edca.cwmax_exp, edca.cwmin_exp, edca.aifsn};
  endfunction

  // Say whether a ring number exists in this build
  function automatic logic ring_exists(input logic [RING_W-1:0] ring);
    return (32'(ring) < AC_NUM + SESSIONS) || ((ring >= RING_TX_CPL) && (ring <= RING_RX_CPL));
  endfunction

  // Say whether a table index exists in this build
  function automatic logic entry_exists(input logic [2:0] table_id,
                                        input logic [TBL_INDEX_W-1:0] index);
    case (table_id)
      3'(TBL_STATION): return 32'(index) < STATIONS;
      3'(TBL_TX_SESS), 3'(TBL_RX_SESS): return 32'(index) < SESSIONS;
      3'(TBL_RING): return (index < TBL_INDEX_W'(512)) && ring_exists(RING_W'(index));
      3'(TBL_KEY): return 1'b1;
      3'(TBL_KEY_CTRL): return 32'(index) < KEY_SLOTS;
      default: return 1'b0;
    endcase
  endfunction

  // Take the station of a transmit session entry
  function automatic logic [STA_W-1:0] sess_station(input logic [TBL_DATA_W-1:0] data);
    tx_sess_entry_t entry;
    entry = data[$bits(tx_sess_entry_t)-1:0];
    return entry.station;
  endfunction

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
          ADDR_ECC_SCRUB, ADDR_ECC_INJECT, ADDR_TSF_LO, ADDR_TSF_HI, ADDR_TBL_TABLE, ADDR_TBL_INDEX,
          ADDR_TBL_CMD, ADDR_TBL_STATUS, ADDR_TBL_DATA0, ADDR_TBL_DATA1, ADDR_TBL_DATA2,
          ADDR_TBL_DATA3, ADDR_IRQ_STATUS, ADDR_IRQ_MASK, ADDR_IRQ_RAW, ADDR_IRQ_ERR_RING,
          ADDR_IRQ_COAL_TX, ADDR_IRQ_COAL_RX, ADDR_ECC_LOG, ADDR_ECC_LOG_SYNDROME,
          ADDR_CNT_BAD_FCS, ADDR_CNT_BAD_DELIM, ADDR_CNT_PHY_ERR, ADDR_CNT_NO_BUFFER,
          ADDR_CNT_DUPLICATE, ADDR_CNT_RETRY, ADDR_CNT_DROP, ADDR_CNT_ACK_SENT, ADDR_CNT_CTS_SENT,
          ADDR_CNT_BA_SENT, ADDR_CNT_CTS_NAV, ADDR_ECC_COUNTS, ADDR_ECC_LOST:
      write_known = 1'b1;
      default: write_known = (write_ring_space && ring_exists(write_ring)) || write_count_sel.known;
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

  cfg_t cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
      cfg_q.basic_rates <= RESET_BASIC_RATES[7:0];
      cfg_q.rts_threshold <= RESET_RTS_THRESHOLD[15:0];
      cfg_q.short_retry_limit <= RESET_RETRY_LIMIT[7:0];
      cfg_q.long_retry_limit <= RESET_RETRY_LIMIT[15:8];
      cfg_q.max_mpdus <= RESET_MAX_MPDUS[6:0];
      cfg_q.ack_timeout_us <= RESET_ACK_TIMEOUT[15:0];
      cfg_q.ba_timeout_us <= RESET_BA_TIMEOUT[15:0];
      cfg_q.bar_timeout_us <= RESET_BAR_TIMEOUT[15:0];
      cfg_q.eifs_us <= RESET_EIFS[15:0];
      cfg_q.rx_buf_size <= RESET_RX_BUF_SIZE[15:0];
      cfg_q.drr_quantum_us <= RESET_DRR_QUANTUM[15:0];
      cfg_q.edca[AC_BK] <= edca_from_word(RESET_EDCA_BK[11:0], RESET_EDCA_BK[31:16]);
      cfg_q.edca[AC_BE] <= edca_from_word(RESET_EDCA_BE[11:0], RESET_EDCA_BE[31:16]);
      cfg_q.edca[AC_VI] <= edca_from_word(RESET_EDCA_VI[11:0], RESET_EDCA_VI[31:16]);
      cfg_q.edca[AC_VO] <= edca_from_word(RESET_EDCA_VO[11:0], RESET_EDCA_VO[31:16]);
    end else if (write_apply) begin
      case (aw_addr_q)
        ADDR_OWN_ADDR_LO: cfg_q.own_addr[31:0] <= w_data_q;
        ADDR_OWN_ADDR_HI: cfg_q.own_addr[47:32] <= w_data_q[15:0];
        ADDR_BSSID_LO: cfg_q.bssid[31:0] <= w_data_q;
        ADDR_BSSID_HI: cfg_q.bssid[47:32] <= w_data_q[15:0];
        ADDR_CTRL: begin
          cfg_q.tx_enable <= w_data_q[0];
          cfg_q.rx_enable <= w_data_q[1];
          cfg_q.accept_group <= w_data_q[2];
        end
        ADDR_BASIC_RATES: cfg_q.basic_rates <= w_data_q[7:0];
        ADDR_RTS_THRESHOLD: cfg_q.rts_threshold <= w_data_q[15:0];
        ADDR_RETRY_LIMIT: begin
          cfg_q.short_retry_limit <= w_data_q[7:0];
          cfg_q.long_retry_limit  <= w_data_q[15:8];
        end
        ADDR_MAX_MPDUS: cfg_q.max_mpdus <= w_data_q[6:0];
        ADDR_ACK_TIMEOUT: cfg_q.ack_timeout_us <= w_data_q[15:0];
        ADDR_BA_TIMEOUT: cfg_q.ba_timeout_us <= w_data_q[15:0];
        ADDR_BAR_TIMEOUT: cfg_q.bar_timeout_us <= w_data_q[15:0];
        ADDR_EIFS: cfg_q.eifs_us <= w_data_q[15:0];
        ADDR_RX_BUF_SIZE: cfg_q.rx_buf_size <= w_data_q[15:0];
        ADDR_DRR_QUANTUM: cfg_q.drr_quantum_us <= w_data_q[15:0];
        ADDR_EDCA_BK: cfg_q.edca[AC_BK] <= edca_from_word(w_data_q[11:0], w_data_q[31:16]);
        ADDR_EDCA_BE: cfg_q.edca[AC_BE] <= edca_from_word(w_data_q[11:0], w_data_q[31:16]);
        ADDR_EDCA_VI: cfg_q.edca[AC_VI] <= edca_from_word(w_data_q[11:0], w_data_q[31:16]);
        ADDR_EDCA_VO: cfg_q.edca[AC_VO] <= edca_from_word(w_data_q[11:0], w_data_q[31:16]);
        default: ;
      endcase
    end
  end

  assign reg_all_cfg = cfg_q;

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

  logic   [            2:0] tbl_table_q;
  logic   [TBL_INDEX_W-1:0] tbl_index_q;
  logic   [ TBL_DATA_W-1:0] tbl_data_q;
  logic                     tbl_done_q;
  logic                     tbl_error_q;
  logic                     tbl_ring_owner_q;
  logic                     tbl_busy;
  logic                     tbl_done_valid;
  logic   [ TBL_DATA_W-1:0] tbl_done_data;
  logic                     tbl_command;
  logic                     tbl_command_ok;
  logic                     tbl_key_read;
  logic                     tbl_start_valid;
  logic                     tbl_start_write;
  table_e                   tbl_start_table;
  logic   [TBL_INDEX_W-1:0] tbl_start_index;
  logic                     ring_read_start;
  logic   [     RING_W-1:0] ring_read_ring_q;
  logic                     ring_read_host_q;
  logic                     window_busy;

  assign tbl_command = write_apply && (aw_addr_q == ADDR_TBL_CMD) && (w_data_q[1:0] != 2'b00);

  // Refuse reads of the key tables, which are write-only
  assign tbl_key_read = w_data_q[1] && ((tbl_table_q == 3'(TBL_KEY)) ||
                                        (tbl_table_q == 3'(TBL_KEY_CTRL)));
  assign tbl_command_ok = !tbl_busy && (w_data_q[1:0] != 2'b11) && !tbl_key_read && entry_exists(
      tbl_table_q, tbl_index_q
  );
  assign window_busy = tbl_busy && !tbl_ring_owner_q;

  // Start a window command, or a ring index read when the engine is free
  assign ring_read_start = ring_read_pending_q && !tbl_busy && !tbl_ring_owner_q;
  assign tbl_start_valid = (tbl_command && tbl_command_ok) || ring_read_start;
  assign tbl_start_write = !ring_read_start && w_data_q[0];
  assign tbl_start_table = ring_read_start ? TBL_RING : table_e'(tbl_table_q);
  assign tbl_start_index = ring_read_start ? TBL_INDEX_W'(ring_read_ring_q) : tbl_index_q;

  clm_regs_tbl u_tbl (
      .clk(clk),
      .rst_n(rst_n),
      .top_tbl_start_valid(tbl_start_valid),
      .top_tbl_start_write(tbl_start_write),
      .top_tbl_start_table(tbl_start_table),
      .top_tbl_start_index(tbl_start_index),
      .top_tbl_start_data(tbl_data_q),
      .tbl_top_busy(tbl_busy),
      .tbl_top_done_valid(tbl_done_valid),
      .tbl_top_done_data(tbl_done_data),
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
      .dma_reg_tbl_rd_data(dma_reg_tbl_rd_data)
  );

  // Keep the window state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_table_q <= '0;
      tbl_index_q <= '0;
      tbl_done_q <= 1'b0;
      tbl_error_q <= 1'b0;
      tbl_ring_owner_q <= 1'b0;
    end else begin
      if (write_apply && (aw_addr_q == ADDR_TBL_TABLE)) begin
        tbl_table_q <= w_data_q[2:0];
      end
      if (write_apply && (aw_addr_q == ADDR_TBL_INDEX)) begin
        tbl_index_q <= w_data_q[TBL_INDEX_W-1:0];
      end
      if (tbl_command) begin
        if (tbl_command_ok) begin
          tbl_done_q  <= 1'b0;
          tbl_error_q <= 1'b0;
        end else begin
          tbl_error_q <= 1'b1;
          if (!tbl_busy) begin
            tbl_done_q <= 1'b0;
          end
        end
      end else if (tbl_done_valid && !tbl_ring_owner_q) begin
        tbl_done_q <= 1'b1;
      end
      if (ring_read_start) begin
        tbl_ring_owner_q <= 1'b1;
      end else if (tbl_done_valid) begin
        tbl_ring_owner_q <= 1'b0;
      end
    end
  end

  // Fill the data words from the host or from a read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_data_q <= '0;
    end else if (write_apply && (aw_addr_q[REG_ADDR_W-1:4] == ADDR_TBL_DATA0[REG_ADDR_W-1:4])) begin
      tbl_data_q[32*aw_addr_q[3:2]+:32] <= w_data_q;
    end else if (tbl_done_valid && !tbl_ring_owner_q) begin
      tbl_data_q <= tbl_done_data;
    end
  end

  // -------------------------------------------------------------------
  // Interrupts
  // -------------------------------------------------------------------

  logic      [ IRQ_W-1:0] irq_raw_q;
  logic      [ IRQ_W-1:0] irq_mask_q;
  logic      [ IRQ_W-1:0] irq_set;
  logic      [ IRQ_W-1:0] irq_clear;
  logic      [RING_W-1:0] err_ring_q;
  logic                   err_seen_q;
  coalesce_t              coal_tx_q;
  coalesce_t              coal_rx_q;
  logic                   tx_fire;
  logic                   rx_fire;

  clm_regs_coalesce u_coal_tx (
      .clk(clk),
      .rst_n(rst_n),
      .top_coal_event(dma_reg_event[DMA_EV_TX_CPL]),
      .top_coal_count(coal_tx_q.count),
      .top_coal_timer_us(coal_tx_q.timer_us),
      .coal_top_fire(tx_fire)
  );

  clm_regs_coalesce u_coal_rx (
      .clk(clk),
      .rst_n(rst_n),
      .top_coal_event(dma_reg_event[DMA_EV_RX_CPL]),
      .top_coal_count(coal_rx_q.count),
      .top_coal_timer_us(coal_rx_q.timer_us),
      .coal_top_fire(rx_fire)
  );

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_TX_CPL] = tx_fire;
    irq_set[IRQ_RX_CPL] = rx_fire;
    irq_set[IRQ_DESC_ERR] = dma_reg_event[DMA_EV_DESC_ERR] || dma_reg_event[DMA_EV_RX_RING_ERR];
    irq_set[IRQ_CPL_WR_ERR] = dma_reg_event[DMA_EV_CPL_WR_ERR];
    irq_set[IRQ_MIC_FAIL] = cry_reg_event[CRY_REG_EV_MIC_FAIL];
    irq_set[IRQ_ECC_UNCORR] = stg_reg_event[STG_REG_EV_ECC_UNCORR];
  end

  assign irq_clear = (write_apply && (aw_addr_q == ADDR_IRQ_STATUS)) ? w_data_q[IRQ_W-1:0] : '0;

  // Let a set win over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_raw_q <= '0;
      irq_mask_q <= '0;
      err_ring_q <= '0;
      err_seen_q <= 1'b0;
      coal_tx_q <= coalesce_t'({RESET_IRQ_COAL_TX[7:0], RESET_IRQ_COAL_TX[31:16]});
      coal_rx_q <= coalesce_t'({RESET_IRQ_COAL_RX[7:0], RESET_IRQ_COAL_RX[31:16]});
      mac_host_irq <= 1'b0;
    end else begin
      irq_raw_q <= (irq_raw_q & ~irq_clear) | irq_set;
      mac_host_irq <= |(irq_raw_q & irq_mask_q);
      if (write_apply && (aw_addr_q == ADDR_IRQ_MASK)) begin
        irq_mask_q <= w_data_q[IRQ_W-1:0];
      end
      if (write_apply && (aw_addr_q == ADDR_IRQ_COAL_TX)) begin
        coal_tx_q <= coalesce_t'({w_data_q[7:0], w_data_q[31:16]});
      end
      if (write_apply && (aw_addr_q == ADDR_IRQ_COAL_RX)) begin
        coal_rx_q <= coalesce_t'({w_data_q[7:0], w_data_q[31:16]});
      end
      if (dma_reg_event[DMA_EV_DESC_ERR] || dma_reg_event[DMA_EV_RX_RING_ERR]) begin
        err_ring_q <= dma_reg_err_ring;
        err_seen_q <= 1'b1;
      end
    end
  end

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
      .ror_reg_cnt_rx_valid(ror_reg_cnt_rx_valid),
      .ror_reg_cnt_rx(ror_reg_cnt_rx),
      .ca_reg_cnt_ac(ca_reg_cnt_ac),
      .top_count_ecc_uncorr(top_reg_cnt_err.ecc_uncorr),
      .top_count_replay(top_reg_cnt_err.replay),
      .top_count_mic_fail(top_reg_cnt_err.mic_fail),
      .top_count_dma_error(top_reg_cnt_err.dma_error),
      .top_count_sess_wr_valid      (tbl_start_valid && tbl_start_write
                                     && (tbl_start_table == TBL_TX_SESS)),
      .top_count_sess_wr_index($clog2(SESSIONS)'(tbl_start_index)),
      .top_count_sess_wr_station(sess_station(tbl_data_q)),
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
      ADDR_OWN_ADDR_LO: read_data = cfg_q.own_addr[31:0];
      ADDR_OWN_ADDR_HI: read_data = 32'(cfg_q.own_addr[47:32]);
      ADDR_BSSID_LO: read_data = cfg_q.bssid[31:0];
      ADDR_BSSID_HI: read_data = 32'(cfg_q.bssid[47:32]);
      ADDR_CTRL: read_data = 32'({cfg_q.accept_group, cfg_q.rx_enable, cfg_q.tx_enable});
      ADDR_BASIC_RATES: read_data = 32'(cfg_q.basic_rates);
      ADDR_RTS_THRESHOLD: read_data = 32'(cfg_q.rts_threshold);
      ADDR_RETRY_LIMIT: read_data = 32'({cfg_q.long_retry_limit, cfg_q.short_retry_limit});
      ADDR_MAX_MPDUS: read_data = 32'(cfg_q.max_mpdus);
      ADDR_ACK_TIMEOUT: read_data = 32'(cfg_q.ack_timeout_us);
      ADDR_BA_TIMEOUT: read_data = 32'(cfg_q.ba_timeout_us);
      ADDR_BAR_TIMEOUT: read_data = 32'(cfg_q.bar_timeout_us);
      ADDR_EIFS: read_data = 32'(cfg_q.eifs_us);
      ADDR_RX_BUF_SIZE: read_data = 32'(cfg_q.rx_buf_size);
      ADDR_DRR_QUANTUM: read_data = 32'(cfg_q.drr_quantum_us);
      ADDR_EDCA_BK: read_data = edca_to_word(cfg_q.edca[AC_BK]);
      ADDR_EDCA_BE: read_data = edca_to_word(cfg_q.edca[AC_BE]);
      ADDR_EDCA_VI: read_data = edca_to_word(cfg_q.edca[AC_VI]);
      ADDR_EDCA_VO: read_data = edca_to_word(cfg_q.edca[AC_VO]);
      ADDR_ECC_SCRUB: read_data = 32'(ecc_scrub_interval);
      ADDR_ECC_INJECT: read_data = '0;
      ADDR_TSF_LO: read_data = ca_all_tsf[31:0];
      ADDR_TSF_HI: read_data = tsf_high_capture_q;
      ADDR_TBL_TABLE: read_data = 32'(tbl_table_q);
      ADDR_TBL_INDEX: read_data = 32'(tbl_index_q);
      ADDR_TBL_CMD: read_data = '0;
      ADDR_TBL_STATUS: read_data = 32'({tbl_error_q, tbl_done_q, window_busy});
      ADDR_TBL_DATA0: read_data = tbl_data_q[31:0];
      ADDR_TBL_DATA1: read_data = tbl_data_q[63:32];
      ADDR_TBL_DATA2: read_data = tbl_data_q[95:64];
      ADDR_TBL_DATA3: read_data = tbl_data_q[127:96];
      ADDR_IRQ_STATUS: read_data = 32'(irq_raw_q & irq_mask_q);
      ADDR_IRQ_MASK: read_data = 32'(irq_mask_q);
      ADDR_IRQ_RAW: read_data = 32'(irq_raw_q);
      ADDR_IRQ_ERR_RING: read_data = {err_seen_q, 22'd0, err_ring_q};
      ADDR_IRQ_COAL_TX: read_data = {coal_tx_q.timer_us, 8'd0, coal_tx_q.count};
      ADDR_IRQ_COAL_RX: read_data = {coal_rx_q.timer_us, 8'd0, coal_rx_q.count};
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
      if (read_take && read_ring_space && ring_exists(read_ring)) begin
        ring_read_pending_q <= 1'b1;
        r_valid_q <= 1'b0;
      end else if (count_read_start) begin
        count_read_pending_q <= 1'b1;
        r_valid_q <= 1'b0;
      end else if (read_take) begin
        r_valid_q <= 1'b1;
      end else if (ring_read_pending_q && tbl_done_valid && tbl_ring_owner_q) begin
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
    end else if (ring_read_pending_q && tbl_done_valid && tbl_ring_owner_q) begin
      r_q.data <= 32'(ring_read_host_q ? tbl_done_data[79:64] : tbl_done_data[95:80]);
      r_q.resp <= AXI_RESP_OKAY;
    end else if (count_read_pending_q && count_read_done) begin
      r_q.data <= count_read_data;
      r_q.resp <= AXI_RESP_OKAY;
    end
  end

  assign reg_host_r_valid = r_valid_q;
  assign reg_host_r = r_q;

endmodule
