// Transmit and receive staging buffers

module clm_stage
  import clm_pkg::*;
#(
    parameter bit          SMALL_BUILD = 1'b0,
    parameter int unsigned TX_RESERVE  = 4
) (
    input logic clk,
    input logic rst_n,

    // Transmit block pool
    input  logic                   agg_stg_alloc_valid,
    input  ac_e                    agg_stg_alloc_ac,
    output logic                   stg_agg_alloc_ready,
    output logic [STG_BLOCK_W-1:0] stg_agg_alloc_block,
    input  logic                   agg_stg_free_valid,
    input  logic [STG_BLOCK_W-1:0] agg_stg_free_block,

    // Transmit builder writes and framer reads
    input  logic                agg_stg_wr_valid,
    input  stg_tx_addr_t        agg_stg_wr_addr,
    input  logic         [63:0] agg_stg_wr_data,
    output logic                stg_agg_wr_ready,
    input  logic                agg_stg_rd_valid,
    input  stg_tx_addr_t        agg_stg_rd_addr,
    output logic                stg_agg_rd_valid,
    output stg_rd_t             stg_agg_rd_data,

    // Receive entries from the deaggregator
    input  logic                            dag_stg_rsv_valid,
    input  logic           [MPDU_LEN_W-1:0] dag_stg_rsv_length,
    input  logic           [MPDU_LEN_W-1:0] dag_stg_ask_length,
    output logic                            stg_dag_rsv_ok,
    input  logic                            dag_stg_wr_valid,
    input  logic           [          63:0] dag_stg_wr_data,
    input  logic                            dag_stg_close_valid,
    input  rx_stage_hdr_t                   dag_stg_close_hdr,
    input  rx_stage_info_t                  dag_stg_close_info,

    // Receive drain toward the DMA
    output logic                  stg_dma_rx_valid,
    input  logic                  dma_stg_rx_ready,
    output logic           [63:0] stg_dma_rx_data,
    output rx_stage_info_t        stg_dma_rx_info,
    output logic                  stg_dma_rx_last,
    output logic                  stg_dma_rx_error,

    // Registers
    input  logic         [            15:0] reg_stg_scrub_interval,
    input  logic                            reg_stg_inject_valid,
    input  logic                            reg_stg_inject_rx,
    input  logic                            reg_stg_inject_double,
    output logic                            stg_reg_log_valid,
    input  logic                            reg_stg_log_ready,
    output stg_err_log_t                    stg_reg_log,
    output logic         [            15:0] stg_reg_corrected_count,
    output logic         [            15:0] stg_reg_uncorrectable_count,
    output logic         [            15:0] stg_reg_lost_count,
    output logic         [STG_REG_EV_W-1:0] stg_reg_event,
    output stg_ecc_event_t                  stg_reg_ecc_event,
    output logic                            stg_all_init_done
);

  localparam int unsigned TX_BANKS = SMALL_BUILD ? 1 : 4;
  localparam int unsigned RX_BANKS = SMALL_BUILD ? 2 : 8;
  localparam int unsigned TX_BLOCKS = TX_BANKS * 2048 * 8 / STG_BLOCK_BYTES;

  logic         tx_init_done;
  logic         rx_init_done;
  logic         pool_init_done;
  logic         tx_log_valid;
  stg_err_log_t tx_log_record;
  logic         rx_log_valid;
  stg_err_log_t rx_log_record;
  logic         pool_alloc_ready;
  logic         tx_wr_ready;

  assign stg_all_init_done = tx_init_done && rx_init_done && pool_init_done;
  assign stg_agg_alloc_ready = pool_alloc_ready && stg_all_init_done;
  assign stg_agg_wr_ready = tx_wr_ready && stg_all_init_done;

  clm_stage_pool #(
      .BLOCKS (TX_BLOCKS),
      .RESERVE(TX_RESERVE)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .agg_stg_alloc_valid(agg_stg_alloc_valid && stg_all_init_done),
      .agg_stg_alloc_ac(agg_stg_alloc_ac),
      .stg_agg_alloc_ready(pool_alloc_ready),
      .stg_agg_alloc_block(stg_agg_alloc_block),
      .agg_stg_free_valid(agg_stg_free_valid),
      .agg_stg_free_block(agg_stg_free_block),
      .init_done(pool_init_done)
  );

  clm_stage_tx #(
      .BANKS(TX_BANKS)
  ) u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .agg_stg_rd_valid(agg_stg_rd_valid),
      .agg_stg_rd_addr(agg_stg_rd_addr),
      .stg_agg_rd_valid(stg_agg_rd_valid),
      .stg_agg_rd_data(stg_agg_rd_data),
      .agg_stg_wr_valid(agg_stg_wr_valid && stg_all_init_done),
      .agg_stg_wr_addr(agg_stg_wr_addr),
      .agg_stg_wr_data(agg_stg_wr_data),
      .stg_agg_wr_ready(tx_wr_ready),
      .scrub_interval(reg_stg_scrub_interval),
      .inject_arm(reg_stg_inject_valid && !reg_stg_inject_rx),
      .inject_double(reg_stg_inject_double),
      .init_done(tx_init_done),
      .log_valid(tx_log_valid),
      .log_record(tx_log_record)
  );

  clm_stage_rx #(
      .BANKS(RX_BANKS)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .dag_stg_rsv_valid(dag_stg_rsv_valid),
      .dag_stg_rsv_length(dag_stg_rsv_length),
      .dag_stg_ask_length(dag_stg_ask_length),
      .stg_dag_rsv_ok(stg_dag_rsv_ok),
      .dag_stg_wr_valid(dag_stg_wr_valid),
      .dag_stg_wr_data(dag_stg_wr_data),
      .dag_stg_close_valid(dag_stg_close_valid),
      .dag_stg_close_hdr(dag_stg_close_hdr),
      .dag_stg_close_info(dag_stg_close_info),
      .stg_dma_rx_valid(stg_dma_rx_valid),
      .dma_stg_rx_ready(dma_stg_rx_ready),
      .stg_dma_rx_data(stg_dma_rx_data),
      .stg_dma_rx_info(stg_dma_rx_info),
      .stg_dma_rx_last(stg_dma_rx_last),
      .stg_dma_rx_error(stg_dma_rx_error),
      .scrub_interval(reg_stg_scrub_interval),
      .inject_arm(reg_stg_inject_valid && reg_stg_inject_rx),
      .inject_double(reg_stg_inject_double),
      .init_done(rx_init_done),
      .log_valid(rx_log_valid),
      .log_record(rx_log_record)
  );

  clm_stage_log u_log (
      .clk(clk),
      .rst_n(rst_n),
      .tx_log_valid(tx_log_valid),
      .tx_log_record(tx_log_record),
      .rx_log_valid(rx_log_valid),
      .rx_log_record(rx_log_record),
      .stg_reg_log_valid(stg_reg_log_valid),
      .reg_stg_log_ready(reg_stg_log_ready),
      .stg_reg_log(stg_reg_log),
      .stg_reg_corrected_count(stg_reg_corrected_count),
      .stg_reg_uncorrectable_count(stg_reg_uncorrectable_count),
      .stg_reg_lost_count(stg_reg_lost_count),
      .stg_reg_event(stg_reg_event),
      .stg_reg_ecc_event(stg_reg_ecc_event)
  );

endmodule
