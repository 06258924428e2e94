// Inline crypto unit

module clm_crypto
  import clm_pkg::*;
  import clm_crypto_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Key table writes
    input  logic    reg_cry_tbl_wr_valid,
    input  tbl_wr_t reg_cry_tbl_wr,
    output logic    cry_reg_tbl_wr_ready,

    // Slot state reads
    input  logic                   reg_cry_tbl_rd_valid,
    input  logic [TBL_INDEX_W-1:0] reg_cry_tbl_rd_index,
    output logic                   cry_reg_tbl_rd_ready,
    output logic                   cry_reg_tbl_rd_valid,
    output logic [ TBL_DATA_W-1:0] cry_reg_tbl_rd_data,

    // Transmit engine, builder to staging
    input  logic     agg_cry_tx_valid,
    output logic     cry_agg_tx_ready,
    input  cry_in_t  agg_cry_tx,
    output logic     cry_stg_tx_valid,
    input  logic     stg_cry_tx_ready,
    output cry_out_t cry_stg_tx,

    // Receive engine, drain to host writes
    input  logic     dma_cry_rx_valid,
    output logic     cry_dma_rx_ready,
    input  cry_in_t  dma_cry_rx,
    output logic     cry_dma_rx_valid,
    input  logic     dma_cry_rx_ready,
    output cry_out_t cry_dma_rx,

    // PN allocation
    input  logic                     agg_cry_pn_req_valid,
    output logic                     cry_agg_pn_req_ready,
    input  logic    [KEY_SLOT_W-1:0] agg_cry_pn_req_slot,
    output logic                     cry_agg_pn_valid,
    output pn_rsp_t                  cry_agg_pn,

    // Slot state for the planner
    input  logic       [KEY_SLOT_W-1:0] agg_cry_key_slot,
    output key_state_t                  cry_agg_key_state,
    input  logic       [KEY_SLOT_W-1:0] agg_cry_bld_slot,
    output key_state_t                  cry_agg_bld_state,
    input  logic       [KEY_SLOT_W-1:0] agg_cry_frm_slot,
    output key_state_t                  cry_agg_frm_state,
    output logic                        cry_agg_key_write_valid,
    output logic       [KEY_SLOT_W-1:0] cry_agg_key_write_slot,

    // Pairwise slots of one station, for the receive drain
    input  logic [STA_W-1:0] dma_cry_key_station,
    output logic [      1:0] cry_dma_key_valid,
    output logic             cry_dma_group_key_valid,

    // Replay check
    input  logic           ror_cry_replay_valid,
    output logic           cry_ror_replay_ready,
    input  replay_req_t    ror_cry_replay,
    output logic           cry_ror_replay_answer_valid,
    output replay_answer_e cry_ror_replay_answer,

    // Events
    output logic [CRY_REG_EV_W-1:0] cry_reg_event
);

  logic                           open_q;
  logic                           tx_in_ready;
  logic                           rx_in_ready;
  logic     [1:0]                 key_req_valid;
  logic     [1:0]                 key_req_ready;
  logic     [1:0][KEY_SLOT_W-1:0] key_req_slot;
  logic     [1:0]                 key_rsp_valid;
  key_rsp_t                       key_rsp;

  // Open the streams one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign cry_agg_tx_ready = open_q && tx_in_ready;
  assign cry_dma_rx_ready = open_q && rx_in_ready;

  clm_crypto_keys #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_keys (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .reg_cry_tbl_wr_valid       (reg_cry_tbl_wr_valid),
      .reg_cry_tbl_wr             (reg_cry_tbl_wr),
      .cry_reg_tbl_wr_ready       (cry_reg_tbl_wr_ready),
      .reg_cry_tbl_rd_valid       (reg_cry_tbl_rd_valid),
      .reg_cry_tbl_rd_index       (reg_cry_tbl_rd_index),
      .cry_reg_tbl_rd_ready       (cry_reg_tbl_rd_ready),
      .cry_reg_tbl_rd_valid       (cry_reg_tbl_rd_valid),
      .cry_reg_tbl_rd_data        (cry_reg_tbl_rd_data),
      .key_req_valid              (key_req_valid),
      .key_req_ready              (key_req_ready),
      .key_req_slot               (key_req_slot),
      .key_rsp_valid              (key_rsp_valid),
      .key_rsp                    (key_rsp),
      .agg_cry_pn_req_valid       (agg_cry_pn_req_valid),
      .cry_agg_pn_req_ready       (cry_agg_pn_req_ready),
      .agg_cry_pn_req_slot        (agg_cry_pn_req_slot),
      .cry_agg_pn_valid           (cry_agg_pn_valid),
      .cry_agg_pn                 (cry_agg_pn),
      .agg_cry_key_slot           (agg_cry_key_slot),
      .cry_agg_key_state          (cry_agg_key_state),
      .agg_cry_bld_slot           (agg_cry_bld_slot),
      .cry_agg_bld_state          (cry_agg_bld_state),
      .agg_cry_frm_slot           (agg_cry_frm_slot),
      .cry_agg_frm_state          (cry_agg_frm_state),
      .cry_agg_key_write_valid    (cry_agg_key_write_valid),
      .cry_agg_key_write_slot     (cry_agg_key_write_slot),
      .dma_cry_key_station        (dma_cry_key_station),
      .cry_dma_key_valid          (cry_dma_key_valid),
      .cry_dma_group_key_valid    (cry_dma_group_key_valid),
      .ror_cry_replay_valid       (ror_cry_replay_valid),
      .cry_ror_replay_ready       (cry_ror_replay_ready),
      .ror_cry_replay             (ror_cry_replay),
      .cry_ror_replay_answer_valid(cry_ror_replay_answer_valid),
      .cry_ror_replay_answer      (cry_ror_replay_answer)
  );

  clm_crypto_engine #(
      .RECEIVE(1'b0)
  ) u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (agg_cry_tx_valid && open_q),
      .in_ready     (tx_in_ready),
      .in_data      (agg_cry_tx),
      .out_valid    (cry_stg_tx_valid),
      .out_ready    (stg_cry_tx_ready),
      .out_data     (cry_stg_tx),
      .key_req_valid(key_req_valid[0]),
      .key_req_ready(key_req_ready[0]),
      .key_req_slot (key_req_slot[0]),
      .key_rsp_valid(key_rsp_valid[0]),
      .key_rsp      (key_rsp)
  );

  clm_crypto_engine #(
      .RECEIVE(1'b1)
  ) u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (dma_cry_rx_valid && open_q),
      .in_ready     (rx_in_ready),
      .in_data      (dma_cry_rx),
      .out_valid    (cry_dma_rx_valid),
      .out_ready    (dma_cry_rx_ready),
      .out_data     (cry_dma_rx),
      .key_req_valid(key_req_valid[1]),
      .key_req_ready(key_req_ready[1]),
      .key_req_slot (key_req_slot[1]),
      .key_rsp_valid(key_rsp_valid[1]),
      .key_rsp      (key_rsp)
  );

  // MIC failures leave the receive engine
  assign cry_reg_event[CRY_REG_EV_MIC_FAIL] = cry_dma_rx_valid && dma_cry_rx_ready &&
                                              cry_dma_rx.last &&
                                              (cry_dma_rx.status == CRY_MIC_FAIL);

endmodule
