// Host DMA

module clm_dma
  import clm_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input cfg_t reg_all_cfg,

    // Table access
    input  logic                      reg_dma_tbl_wr_valid,
    output logic                      dma_reg_tbl_wr_ready,
    input  tbl_wr_t                   reg_dma_tbl_wr,
    input  logic                      reg_dma_tbl_rd_valid,
    output logic                      dma_reg_tbl_rd_ready,
    input  logic    [TBL_INDEX_W-1:0] reg_dma_tbl_rd_index,
    output logic                      dma_reg_tbl_rd_valid,
    output logic    [ TBL_DATA_W-1:0] dma_reg_tbl_rd_data,

    // Doorbells
    input logic                    reg_dma_doorbell_valid,
    input logic [      RING_W-1:0] reg_dma_doorbell_ring,
    input logic [RING_INDEX_W-1:0] reg_dma_doorbell_index,

    // Events
    output logic           [DMA_EV_W-1:0] dma_reg_event,
    output logic           [  RING_W-1:0] dma_reg_err_ring,
    output dma_err_event_t                dma_reg_err_event,
    output logic                          dma_reg_cnt_rx_valid,
    output cnt_rx_event_t                 dma_reg_cnt_rx,
    input  logic                          reg_dma_cnt_rx_ready,
    output logic                          dma_reg_cnt_mic_short,

    // Channel access
    output logic         dma_ca_qevent_valid,
    output queue_event_t dma_ca_qevent,

    // Category ring restarts
    output logic       dma_ring_restart_valid,
    output logic [1:0] dma_ring_restart_ring,
    output logic [RING_EPOCH_W-1:0] dma_ring_restart_epoch,

    // Transmit aggregator
    input  logic      agg_dma_desc_req_valid,
    output logic      dma_agg_desc_req_ready,
    input  desc_req_t agg_dma_desc_req,
    output logic      dma_agg_desc_valid,
    input  logic      agg_dma_desc_ready,
    output desc_rsp_t dma_agg_desc,
    input  logic      agg_dma_data_req_valid,
    output logic      dma_agg_data_req_ready,
    input  data_req_t agg_dma_data_req,
    output logic      dma_agg_data_valid,
    input  logic      agg_dma_data_ready,
    output data_rsp_t dma_agg_data,

    // Transmit scoreboard
    input  logic        tba_dma_cpl_valid,
    output logic        dma_tba_cpl_ready,
    input  tx_cpl_req_t tba_dma_cpl,

    // Receive deaggregator
    output logic dma_dag_buf_avail,
    input  logic dag_dma_buf_take,
    input  logic dag_dma_buf_return,

    // Receive staging drain
    input  logic        stg_dma_rx_valid,
    output logic        dma_stg_rx_ready,
    input  logic           [63:0] stg_dma_rx_data,
    input  rx_stage_info_t        stg_dma_rx_info,
    input  logic                  stg_dma_rx_last,
    input  logic                  stg_dma_rx_error,

    // Receive engine of the crypto unit and replay checks, for the drain
    output logic                           dma_cry_rx_valid,
    input  logic                           cry_dma_rx_ready,
    output clm_crypto_pkg::cry_in_t        dma_cry_rx,
    input  logic                           cry_dma_rx_valid,
    output logic                           dma_cry_rx_ready,
    input  clm_crypto_pkg::cry_out_t       cry_dma_rx,
    output logic                 [STA_W-1:0] dma_cry_key_station,
    input  logic                 [      1:0] cry_dma_key_valid,
    input  logic                             cry_dma_group_key_valid,
    output logic                           dma_cry_replay_valid,
    input  logic                           cry_dma_replay_ready,
    output clm_crypto_pkg::replay_req_t    dma_cry_replay,
    input  logic                           cry_dma_replay_answer_valid,
    input  clm_crypto_pkg::replay_answer_e cry_dma_replay_answer,

    // Receive reorder engine
    output logic        dma_ror_result_valid,
    input  logic        ror_dma_result_ready,
    output ror_result_t dma_ror_result,
    output ror_key_t    dma_ror_result_key,
    input  logic        ror_dma_release_valid,
    output logic        dma_ror_release_ready,
    input  rx_cpl_t     ror_dma_release,

    // Host memory, AXI4 manager
    output logic    mac_mem_aw_valid,
    output axi_ax_t mac_mem_aw,
    input  logic    mem_mac_aw_ready,
    output logic    mac_mem_w_valid,
    output axi_w_t  mac_mem_w,
    input  logic    mem_mac_w_ready,
    input  logic    mem_mac_b_valid,
    input  axi_b_t  mem_mac_b,
    output logic    mac_mem_b_ready,
    output logic    mac_mem_ar_valid,
    output axi_ax_t mac_mem_ar,
    input  logic    mem_mac_ar_ready,
    input  logic    mem_mac_r_valid,
    input  axi_r_t  mem_mac_r,
    output logic    mac_mem_r_ready
);

  localparam int unsigned TX_RINGS = AC_NUM + (SMALL_BUILD ? 16 : 256);
  localparam int unsigned CLIENT_DESC = 0;
  localparam int unsigned CLIENT_TX_DATA = 1;
  localparam int unsigned CLIENT_RX_RING = 2;
  localparam int unsigned CLIENT_RX_DATA = 0;
  localparam int unsigned CLIENT_TX_CPL = 1;
  localparam int unsigned CLIENT_RX_CPL = 2;
  localparam int unsigned TX_CPL_PHASE_BIT = 63;

  // Ring fields that travel with a transmit completion write
  typedef struct packed {
    logic [RING_EPOCH_W-1:0] epoch;
    logic [SESS_GEN_W-1:0]   gen;
    logic [SN_W-1:0]         window_sn;
    logic [RING_W-1:0]       ring;
    logic [RING_INDEX_W-1:0] index;
    logic [SN_W-1:0]         sn;
    logic [5:0]              msdus;
  } tx_side_t;

  localparam int unsigned TX_SIDE_W = $bits(tx_side_t);
  localparam int unsigned RX_CPL_PHASE_BIT = 39;

  // Routing of table writes and doorbells
  logic                                            wr_ring_table;
  logic                                            wr_session_table;
  logic                                            wr_tx_ring;
  logic                                            setup_valid;
  logic                                            setup_ready;
  logic         [      RING_W-1:0]                 setup_ring;
  logic                                            doorbell_tx;
  dma_ring_rd_t                                    read_other;
  dma_ring_rd_t                                    read_data;
  logic                                            read_valid;
  ring_entry_t                                     wr_entry;

  // Ring table to descriptor reads
  logic                                            job_valid;
  logic         [      RING_W-1:0]                 job_ring;
  logic         [RING_INDEX_W-1:0]                 job_index;
  logic         [             3:0]                 job_count;
  logic         [  AXI_ADDR_W-1:9]                 job_base;
  logic         [             3:0]                 job_size_exp;
  logic         [             3:0]                 job_fifo_count;
  logic                                            desc_error;
  logic         [      RING_W-1:0]                 desc_error_ring;

  // Completion rings
  dma_ring_rd_t                                    tx_cpl_state;
  dma_ring_rd_t                                    rx_cpl_state;
  dma_ring_rd_t                                    rxbuf_state;
  tx_cpl_t                                         tx_cpl_data;
  logic         [      RING_W-1:0]                 tx_cpl_ring;
  tx_side_t                                        tx_cpl_side;
  logic                                            tx_done_valid;
  logic                                            tx_done_ready;
  tx_side_t                                        tx_done_side;
  logic                                            tx_cpl_written;
  logic                                            tx_cpl_error;
  logic                                            rx_cpl_valid;
  logic                                            rx_cpl_ready;
  logic                                            rx_cpl_counted;
  logic                                            rx_cpl_offer;
  rx_cpl_t                                         rx_cpl_data;
  logic                                            rx_done_valid;
  logic         [             0:0]                 rx_done_side;
  logic                                            rx_cpl_written;
  logic                                            rx_cpl_error;
  logic                                            rx_pick_release_q;
  logic                                            rx_take_ring;
  logic                                            rx_take_release;
  logic                                            ring_cpl_valid;
  logic                                            ring_cpl_ready;
  rx_cpl_t                                         ring_cpl;
  logic                                            drain_cpl_valid;
  logic                                            drain_cpl_ready;
  rx_cpl_t                                         drain_cpl;

  // Receive buffers
  logic                                            free_valid;
  logic                                            free_ready;
  logic         [  AXI_ADDR_W-1:0]                 free_addr;
  logic         [            15:0]                 free_index;
  logic                                            rxbuf_error;
  logic                                            drain_error;
  logic                                            data_error;

  // AXI clients
  logic         [             2:0]                 read_ar_valid;
  logic         [             2:0]                 read_ar_ready;
  logic         [             2:0][AXI_ADDR_W-1:0] read_ar_addr;
  logic         [             2:0][           7:0] read_ar_len;
  logic         [             2:0]                 read_r_valid;
  axi_r_t                                          read_r;
  logic         [             2:0]                 write_aw_valid;
  logic         [             2:0]                 write_aw_ready;
  logic         [             2:0][AXI_ADDR_W-1:0] write_aw_addr;
  logic         [             2:0][           7:0] write_aw_len;
  logic         [             2:0]                 write_w_valid;
  logic         [             2:0]                 write_w_ready;
  axi_w_t       [             2:0]                 write_w;
  logic         [             2:0]                 write_b_valid;
  logic                                            write_b_error;
  logic         [             5:0]                 reads_in_flight;

  // Port gating until the first cycle after reset
  logic                                            open_q;
  logic                                            tbl_wr_valid;
  logic                                            tbl_rd_valid;
  logic                                            tbl_rd_ready;
  logic                                            doorbell_valid;
  logic                                            desc_req_valid;
  logic                                            desc_req_ready;
  logic                                            data_req_valid;
  logic                                            data_req_ready;
  logic                                            cpl_req_valid;
  logic                                            cpl_req_ready;
  logic                                            stage_valid;
  logic                                            stage_ready;
  logic                                            release_valid;
  logic                                            buf_take;
  logic                                            buf_return;

  // Accept nothing while in reset and in the first cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign tbl_wr_valid = open_q && reg_dma_tbl_wr_valid;
  assign tbl_rd_valid = open_q && reg_dma_tbl_rd_valid;
  assign dma_reg_tbl_rd_ready = open_q && tbl_rd_ready;
  assign doorbell_valid = open_q && reg_dma_doorbell_valid;
  assign desc_req_valid = open_q && agg_dma_desc_req_valid;
  assign dma_agg_desc_req_ready = open_q && desc_req_ready;
  assign data_req_valid = open_q && agg_dma_data_req_valid;
  assign dma_agg_data_req_ready = open_q && data_req_ready;
  assign cpl_req_valid = open_q && tba_dma_cpl_valid;
  assign dma_tba_cpl_ready = open_q && cpl_req_ready;
  assign stage_valid = open_q && stg_dma_rx_valid;
  assign dma_stg_rx_ready = open_q && stage_ready;
  assign release_valid = open_q && ror_dma_release_valid;
  assign buf_take = open_q && dag_dma_buf_take;
  assign buf_return = open_q && dag_dma_buf_return;

  // Route table writes by table and ring
  assign wr_entry = ring_entry_t'(reg_dma_tbl_wr.data[$bits(ring_entry_t)-1:0]);
  assign wr_ring_table = tbl_wr_valid && (reg_dma_tbl_wr.table_id == TBL_RING);
  assign wr_session_table = tbl_wr_valid && (reg_dma_tbl_wr.table_id == TBL_TX_SESS)
                            && (32'(reg_dma_tbl_wr.index) < TX_RINGS - AC_NUM);
  assign wr_tx_ring = wr_ring_table && (32'(reg_dma_tbl_wr.index) < TX_RINGS);
  assign setup_valid = wr_tx_ring || wr_session_table;
  assign setup_ring = wr_session_table ? RING_W'(reg_dma_tbl_wr.index) + RING_W'(AC_NUM)
                                       : RING_W'(reg_dma_tbl_wr.index);
  assign dma_reg_tbl_wr_ready = open_q && (setup_valid ? setup_ready : 1'b1);

  assign doorbell_tx = doorbell_valid && (32'(reg_dma_doorbell_ring) < TX_RINGS);

  // Table reads of the host rings come through the ring pipeline to stay in order
  always_comb begin
    case (RING_W'(reg_dma_tbl_rd_index))
      RING_TX_CPL: read_other = tx_cpl_state;
      RING_RX_BUF: read_other = rxbuf_state;
      RING_RX_CPL: read_other = rx_cpl_state;
      default: read_other = '0;
    endcase
  end

  assign dma_reg_tbl_rd_valid = read_valid;
  assign dma_reg_tbl_rd_data  = TBL_DATA_W'(read_data);

  // Transmit ring table
  clm_dma_ring #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .top_ring_doorbell_valid(doorbell_tx),
      .top_ring_doorbell_ring(reg_dma_doorbell_ring),
      .top_ring_doorbell_index(reg_dma_doorbell_index),
      .top_ring_setup_valid(setup_valid),
      .ring_top_setup_ready(setup_ready),
      .top_ring_setup_session(wr_session_table),
      .top_ring_setup_ring(setup_ring),
      .top_ring_setup_data(reg_dma_tbl_wr.data),
      .top_ring_read_valid(tbl_rd_valid),
      .ring_top_read_ready(tbl_rd_ready),
      .top_ring_read_ring(RING_W'(reg_dma_tbl_rd_index)),
      .top_ring_read_other(read_other),
      .ring_top_read_valid(read_valid),
      .ring_top_read_data(read_data),
      .agg_ring_fetch_valid(desc_req_valid),
      .ring_agg_fetch_ready(desc_req_ready),
      .agg_ring_fetch(agg_dma_desc_req),
      .desc_ring_job_count(job_fifo_count),
      .ring_desc_job_valid(job_valid),
      .ring_desc_job_ring(job_ring),
      .ring_desc_job_index(job_index),
      .ring_desc_job_count(job_count),
      .ring_desc_job_base(job_base),
      .ring_desc_job_size_exp(job_size_exp),
      .cpl_ring_done_valid(tx_done_valid),
      .ring_cpl_done_ready(tx_done_ready),
      .cpl_ring_done_ring(tx_done_side.ring),
      .cpl_ring_done_index(tx_done_side.index),
      .cpl_ring_done_sn(tx_done_side.sn),
      .cpl_ring_done_msdus(tx_done_side.msdus),
      .cpl_ring_done_epoch(tx_done_side.epoch),
      .cpl_ring_done_gen(tx_done_side.gen),
      .cpl_ring_done_window_sn(tx_done_side.window_sn),
      .dma_ring_restart_valid(dma_ring_restart_valid),
      .dma_ring_restart_ring(dma_ring_restart_ring),
      .dma_ring_restart_epoch(dma_ring_restart_epoch),
      .dma_ca_qevent_valid(dma_ca_qevent_valid),
      .dma_ca_qevent(dma_ca_qevent)
  );

  // Descriptor reads
  clm_dma_desc_rd u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .ring_desc_job_valid(job_valid),
      .ring_desc_job_ring(job_ring),
      .ring_desc_job_index(job_index),
      .ring_desc_job_count(job_count),
      .ring_desc_job_base(job_base),
      .ring_desc_job_size_exp(job_size_exp),
      .desc_ring_job_count(job_fifo_count),
      .desc_axi_ar_valid(read_ar_valid[CLIENT_DESC]),
      .axi_desc_ar_ready(read_ar_ready[CLIENT_DESC]),
      .desc_axi_ar_addr(read_ar_addr[CLIENT_DESC]),
      .desc_axi_ar_len(read_ar_len[CLIENT_DESC]),
      .axi_desc_r_valid(read_r_valid[CLIENT_DESC]),
      .axi_desc_r(read_r),
      .dma_agg_desc_valid(dma_agg_desc_valid),
      .agg_dma_desc_ready(agg_dma_desc_ready),
      .dma_agg_desc(dma_agg_desc),
      .desc_top_error(desc_error),
      .desc_top_error_ring(desc_error_ring)
  );

  // Transmit buffer reads
  clm_dma_data_rd #(
      .LAND_DEPTH(SMALL_BUILD ? 64 : 128)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .agg_dma_data_req_valid(data_req_valid),
      .dma_agg_data_req_ready(data_req_ready),
      .agg_dma_data_req(agg_dma_data_req),
      .data_axi_ar_valid(read_ar_valid[CLIENT_TX_DATA]),
      .axi_data_ar_ready(read_ar_ready[CLIENT_TX_DATA]),
      .data_axi_ar_addr(read_ar_addr[CLIENT_TX_DATA]),
      .data_axi_ar_len(read_ar_len[CLIENT_TX_DATA]),
      .axi_data_r_valid(read_r_valid[CLIENT_TX_DATA]),
      .axi_data_r(read_r),
      .dma_agg_data_valid(dma_agg_data_valid),
      .agg_dma_data_ready(agg_dma_data_ready),
      .dma_agg_data(dma_agg_data),
      .data_top_error(data_error)
  );

  // Receive buffer ring
  clm_dma_rxbuf u_rxbuf (
      .clk(clk),
      .rst_n(rst_n),
      .top_rxbuf_setup_valid(wr_ring_table && (RING_W'(reg_dma_tbl_wr.index) == RING_RX_BUF)),
      .top_rxbuf_setup(wr_entry),
      .top_rxbuf_doorbell_valid(doorbell_valid && (reg_dma_doorbell_ring == RING_RX_BUF)),
      .top_rxbuf_doorbell_index(reg_dma_doorbell_index),
      .rxbuf_top_state(rxbuf_state),
      .rxbuf_axi_ar_valid(read_ar_valid[CLIENT_RX_RING]),
      .axi_rxbuf_ar_ready(read_ar_ready[CLIENT_RX_RING]),
      .rxbuf_axi_ar_addr(read_ar_addr[CLIENT_RX_RING]),
      .rxbuf_axi_ar_len(read_ar_len[CLIENT_RX_RING]),
      .axi_rxbuf_r_valid(read_r_valid[CLIENT_RX_RING]),
      .axi_rxbuf_r(read_r),
      .dma_dag_buf_avail(dma_dag_buf_avail),
      .dag_dma_buf_take(buf_take),
      .dag_dma_buf_return(buf_return),
      .rxbuf_drain_valid(free_valid),
      .drain_rxbuf_ready(free_ready),
      .rxbuf_drain_addr(free_addr),
      .rxbuf_drain_index(free_index),
      .rxbuf_cpl_valid(ring_cpl_valid),
      .cpl_rxbuf_ready(ring_cpl_ready),
      .rxbuf_cpl(ring_cpl),
      .rxbuf_top_error(rxbuf_error)
  );

  // Receive drain
  clm_dma_rx_drain #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_rx_buf_size(reg_all_cfg.rx_buf_size),
      .stg_dma_rx_valid(stage_valid),
      .dma_stg_rx_ready(stage_ready),
      .stg_dma_rx_data(stg_dma_rx_data),
      .stg_dma_rx_info(stg_dma_rx_info),
      .stg_dma_rx_last(stg_dma_rx_last),
      .stg_dma_rx_error(stg_dma_rx_error),
      .rxbuf_drain_valid(free_valid),
      .drain_rxbuf_ready(free_ready),
      .rxbuf_drain_addr(free_addr),
      .rxbuf_drain_index(free_index),
      .dma_cry_rx_valid(dma_cry_rx_valid),
      .cry_dma_rx_ready(cry_dma_rx_ready),
      .dma_cry_rx(dma_cry_rx),
      .cry_dma_rx_valid(cry_dma_rx_valid),
      .dma_cry_rx_ready(dma_cry_rx_ready),
      .cry_dma_rx(cry_dma_rx),
      .dma_cry_key_station(dma_cry_key_station),
      .cry_dma_key_valid(cry_dma_key_valid),
      .cry_dma_group_key_valid(cry_dma_group_key_valid),
      .dma_cry_replay_valid(dma_cry_replay_valid),
      .cry_dma_replay_ready(cry_dma_replay_ready),
      .dma_cry_replay(dma_cry_replay),
      .cry_dma_replay_answer_valid(cry_dma_replay_answer_valid),
      .cry_dma_replay_answer(cry_dma_replay_answer),
      .drain_axi_aw_valid(write_aw_valid[CLIENT_RX_DATA]),
      .axi_drain_aw_ready(write_aw_ready[CLIENT_RX_DATA]),
      .drain_axi_aw_addr(write_aw_addr[CLIENT_RX_DATA]),
      .drain_axi_aw_len(write_aw_len[CLIENT_RX_DATA]),
      .drain_axi_w_valid(write_w_valid[CLIENT_RX_DATA]),
      .axi_drain_w_ready(write_w_ready[CLIENT_RX_DATA]),
      .drain_axi_w(write_w[CLIENT_RX_DATA]),
      .axi_drain_b_valid(write_b_valid[CLIENT_RX_DATA]),
      .axi_drain_b_error(write_b_error),
      .dma_ror_result_valid(dma_ror_result_valid),
      .ror_dma_result_ready(ror_dma_result_ready),
      .dma_ror_result(dma_ror_result),
      .dma_ror_result_key(dma_ror_result_key),
      .drain_rxcpl_valid(drain_cpl_valid),
      .rxcpl_drain_ready(drain_cpl_ready),
      .drain_rxcpl(drain_cpl),
      .drain_top_error(drain_error),
      .drain_top_mic_short(dma_reg_cnt_mic_short)
  );

  // Transmit completions carry their ring number and return slots when written
  assign tx_cpl_ring = tba_dma_cpl.txq.is_session ? RING_W'(tba_dma_cpl.txq.session) + RING_W'(AC_NUM)
                                                  : RING_W'(tba_dma_cpl.txq.session[1:0]);

  always_comb begin
    tx_cpl_data = tba_dma_cpl.cpl;
    tx_cpl_data.ring = tx_cpl_ring;
    tx_cpl_data.msdus = 16'(tba_dma_cpl.msdus);
  end

  assign tx_cpl_side = '{
          epoch: tba_dma_cpl.ring_epoch,
          gen: tba_dma_cpl.session_gen,
          window_sn: tba_dma_cpl.window_sn,
          ring: tx_cpl_ring,
          index: tba_dma_cpl.desc_index + RING_INDEX_W'(tba_dma_cpl.msdus),
          sn: tba_dma_cpl.cpl.sn,
          msdus: tba_dma_cpl.msdus
      };

  clm_dma_cpl_wr #(
      .PHASE_BIT(TX_CPL_PHASE_BIT),
      .SIDE_W(TX_SIDE_W)
  ) u_tx_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .top_cpl_setup_valid(wr_ring_table && (RING_W'(reg_dma_tbl_wr.index) == RING_TX_CPL)),
      .top_cpl_setup(wr_entry),
      .top_cpl_doorbell_valid(doorbell_valid && (reg_dma_doorbell_ring == RING_TX_CPL)),
      .top_cpl_doorbell_index(reg_dma_doorbell_index),
      .cpl_top_state(tx_cpl_state),
      .src_cpl_valid(cpl_req_valid),
      .cpl_src_ready(cpl_req_ready),
      .src_cpl_data(tx_cpl_data),
      .src_cpl_side(tx_cpl_side),
      .cpl_axi_aw_valid(write_aw_valid[CLIENT_TX_CPL]),
      .axi_cpl_aw_ready(write_aw_ready[CLIENT_TX_CPL]),
      .cpl_axi_aw_addr(write_aw_addr[CLIENT_TX_CPL]),
      .cpl_axi_w_valid(write_w_valid[CLIENT_TX_CPL]),
      .axi_cpl_w_ready(write_w_ready[CLIENT_TX_CPL]),
      .cpl_axi_w(write_w[CLIENT_TX_CPL]),
      .axi_cpl_b_valid(write_b_valid[CLIENT_TX_CPL]),
      .axi_cpl_b_error(write_b_error),
      .cpl_src_done_valid(tx_done_valid),
      .src_cpl_done_ready(tx_done_ready),
      .cpl_src_done_side(tx_done_side),
      .cpl_top_written(tx_cpl_written),
      .cpl_top_error(tx_cpl_error)
  );

  // Share the receive completion ring between failed buffer entries, releases
  // and drained MPDUs. Failed entries go first, because they hold up the free
  // buffers behind them.
  assign rx_take_ring = ring_cpl_valid;
  assign rx_take_release = !rx_take_ring && release_valid
                           && (rx_pick_release_q || !drain_cpl_valid);
  assign rx_cpl_valid = ring_cpl_valid || release_valid || drain_cpl_valid;
  assign rx_cpl_data = rx_take_ring ? ring_cpl : rx_take_release ? ror_dma_release : drain_cpl;
  assign ring_cpl_ready = rx_take_ring && rx_cpl_ready;
  assign dma_ror_release_ready = rx_take_release && rx_cpl_ready;
  assign drain_cpl_ready = !rx_take_ring && !rx_take_release && rx_cpl_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_pick_release_q <= 1'b0;
    end else if (rx_cpl_valid && rx_cpl_ready && !rx_take_ring) begin
      rx_pick_release_q <= !rx_take_release;
    end
  end

  // Count every receive completion whose station is known, in session or
  // not. Offer it to the ring only while the counters can take its event.
  assign rx_cpl_counted = rx_cpl_data.in_session || rx_cpl_data.station_known;
  assign rx_cpl_offer = rx_cpl_valid && (reg_dma_cnt_rx_ready || !rx_cpl_counted);
  assign dma_reg_cnt_rx_valid = rx_cpl_ready && rx_cpl_counted;
  assign dma_reg_cnt_rx = '{
          station: rx_cpl_data.station,
          status: rx_cpl_data.status,
          octets: rx_cpl_data.length
      };

  clm_dma_cpl_wr #(
      .PHASE_BIT(RX_CPL_PHASE_BIT),
      .SIDE_W(1)
  ) u_rx_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .top_cpl_setup_valid(wr_ring_table && (RING_W'(reg_dma_tbl_wr.index) == RING_RX_CPL)),
      .top_cpl_setup(wr_entry),
      .top_cpl_doorbell_valid(doorbell_valid && (reg_dma_doorbell_ring == RING_RX_CPL)),
      .top_cpl_doorbell_index(reg_dma_doorbell_index),
      .cpl_top_state(rx_cpl_state),
      .src_cpl_valid(rx_cpl_offer),
      .cpl_src_ready(rx_cpl_ready),
      .src_cpl_data(rx_cpl_data),
      .src_cpl_side(1'b0),
      .cpl_axi_aw_valid(write_aw_valid[CLIENT_RX_CPL]),
      .axi_cpl_aw_ready(write_aw_ready[CLIENT_RX_CPL]),
      .cpl_axi_aw_addr(write_aw_addr[CLIENT_RX_CPL]),
      .cpl_axi_w_valid(write_w_valid[CLIENT_RX_CPL]),
      .axi_cpl_w_ready(write_w_ready[CLIENT_RX_CPL]),
      .cpl_axi_w(write_w[CLIENT_RX_CPL]),
      .axi_cpl_b_valid(write_b_valid[CLIENT_RX_CPL]),
      .axi_cpl_b_error(write_b_error),
      .cpl_src_done_valid(rx_done_valid),
      .src_cpl_done_ready(1'b1),
      .cpl_src_done_side(rx_done_side),
      .cpl_top_written(rx_cpl_written),
      .cpl_top_error(rx_cpl_error)
  );

  assign write_aw_len[CLIENT_TX_CPL] = '0;
  assign write_aw_len[CLIENT_RX_CPL] = '0;

  // AXI4 port
  clm_dma_axi u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .client_axi_ar_valid(read_ar_valid),
      .axi_client_ar_ready(read_ar_ready),
      .client_axi_ar_addr(read_ar_addr),
      .client_axi_ar_len(read_ar_len),
      .axi_client_r_valid(read_r_valid),
      .axi_client_r(read_r),
      .client_axi_aw_valid(write_aw_valid),
      .axi_client_aw_ready(write_aw_ready),
      .client_axi_aw_addr(write_aw_addr),
      .client_axi_aw_len(write_aw_len),
      .client_axi_w_valid(write_w_valid),
      .axi_client_w_ready(write_w_ready),
      .client_axi_w(write_w),
      .axi_client_b_valid(write_b_valid),
      .axi_client_b_error(write_b_error),
      .mac_mem_aw_valid(mac_mem_aw_valid),
      .mac_mem_aw(mac_mem_aw),
      .mem_mac_aw_ready(mem_mac_aw_ready),
      .mac_mem_w_valid(mac_mem_w_valid),
      .mac_mem_w(mac_mem_w),
      .mem_mac_w_ready(mem_mac_w_ready),
      .mem_mac_b_valid(mem_mac_b_valid),
      .mem_mac_b(mem_mac_b),
      .mac_mem_b_ready(mac_mem_b_ready),
      .mac_mem_ar_valid(mac_mem_ar_valid),
      .mac_mem_ar(mac_mem_ar),
      .mem_mac_ar_ready(mem_mac_ar_ready),
      .mem_mac_r_valid(mem_mac_r_valid),
      .mem_mac_r(mem_mac_r),
      .mac_mem_r_ready(mac_mem_r_ready),
      .axi_top_reads(reads_in_flight)
  );

  // Gather one-cycle events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_reg_event <= '0;
      dma_reg_err_ring <= '0;
      dma_reg_err_event <= '0;
    end else begin
      dma_reg_event <= '0;
      dma_reg_event[DMA_EV_TX_CPL] <= tx_cpl_written;
      dma_reg_event[DMA_EV_RX_CPL] <= rx_cpl_written;
      dma_reg_event[DMA_EV_DESC_ERR] <= desc_error;
      dma_reg_event[DMA_EV_CPL_WR_ERR] <= tx_cpl_error || rx_cpl_error;
      dma_reg_event[DMA_EV_TX_DATA_ERR] <= data_error;
      dma_reg_event[DMA_EV_RX_DATA_ERR] <= drain_error;
      dma_reg_event[DMA_EV_RX_RING_ERR] <= rxbuf_error;
      dma_reg_err_event <= '{
          desc_read_err: desc_error,
          tx_data_read_err: data_error,
          rx_ring_read_err: rxbuf_error,
          rx_data_write_err: drain_error,
          tx_cpl_write_err: tx_cpl_error,
          rx_cpl_write_err: rx_cpl_error
      };
      if (desc_error) begin
        dma_reg_err_ring <= desc_error_ring;
      end else if (rxbuf_error) begin
        dma_reg_err_ring <= RING_RX_BUF;
      end
    end
  end

endmodule
